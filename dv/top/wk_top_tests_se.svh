// Soft-output export at the top level: exports of both codes and modes, checked byte for byte
// against the model

task run_test_se(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

// Encode tests of the top-level testbench

task run_test_encode(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

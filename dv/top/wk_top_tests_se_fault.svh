// Soft-output export at the top level: faults, held responses, watchdog, resets and random
// traffic in the read-out

task run_test_se_fault(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

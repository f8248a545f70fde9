// Aborts in the early and late windows of each job phase

task run_test_abort(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

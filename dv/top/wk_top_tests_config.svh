// Configuration changes while jobs run, and queue reset against outstanding writes

task run_test_config(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

// HARQ tests of the top-level testbench: record read, combining, record checks and write-back

task run_test_harq(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask

// Smoke test of the gate-level run: the binary smoke decode, then one job of each kind of the
// double-binary code

task run_test_gate(input string name, output bit found);
  found = 1'b1;
  case (name)
    "gate_smoke": test_gate_smoke();
    default: found = 1'b0;
  endcase
endtask

task test_gate_smoke();
  wk_top_job job;
  test_smoke();

  // Double-binary decode and encode in flight together
  job = db_decode(0, 1088, 2 * 1088, 0, 8, 1'b1, ChanAwgn, snr_for(1088, 2 * 1088, 2.0), 9);
  check(job.status == StatusOk, "double-binary smoke burst decodes in the model");
  post(job);

  // Redundancy version 3 wraps the circular buffer of 3K positions
  post(db_encode(0, 1088, 2 * 1088, 3, 7, 3));
  wait_done(100_000);
endtask

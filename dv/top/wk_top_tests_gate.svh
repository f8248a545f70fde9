// Tests of the gate-level runs, kept short enough for the netlist

task run_test_gate(input string name, output bit found);
  found = 1'b1;
  case (name)
    "gate_smoke": test_gate_smoke();
    "gate_export": test_gate_export();
    default: found = 1'b0;
  endcase
endtask

// The binary smoke decode, then one job of each kind of the double-binary code

task test_gate_smoke();
  test_smoke();
  gate_db_pair();
endtask

task gate_db_pair();
  wk_top_job job;

  // Double-binary decode and encode in flight together
  job = db_decode(0, 1088, 2 * 1088, 0, 8, 1'b1, ChanAwgn, snr_for(1088, 2 * 1088, 2.0), 9);
  check(job.status == StatusOk, "double-binary smoke burst decodes in the model");
  post(job);

  // Redundancy version 3 wraps the circular buffer of 3K positions
  post(db_encode(0, 1088, 2 * 1088, 3, 7, 3));
  wait_done(100_000);
endtask

// The scoreboard compares bytes with !=, which an unknown byte passes. At gate level every
// decoded, written-back and exported byte must also be known, so we compare them here once
// more with !==.
function void gate_compare(wk_top_job job, string what, addr_t addr, logic [7:0] expected[]);
  int unknown = 0;
  int wrong = 0;
  foreach (expected[i]) begin
    logic [7:0] value = mem_read_byte(addr + addr_t'(i));
    if ($isunknown(value)) begin
      if (unknown < 4) note($sformatf("%s: %s byte %0d unknown: %b", job.name(), what, i, value));
      unknown++;
    end else if (value !== expected[i]) begin
      wrong++;
    end
  end
  check(unknown == 0 && wrong == 0, $sformatf(
        "%s: %0d %s bytes unknown and %0d wrong of %0d",
        job.name(),
        unknown,
        what,
        wrong,
        expected.size()
        ));
endfunction

function void gate_known_bytes(wk_top_job job);
  if (job.check_output) gate_compare(job, "output", job.out_addr, job.expect_out);
  if (job.rec_written) gate_compare(job, "record", job.rec_addr, job.expect_rec);
  if (job.export_soft) gate_compare(job, "soft", job.soft_addr, job.expect_soft);
endfunction

// Every read-out of an input buffer also reads its export arrays. Right after reset no export
// word is written, so we first write back a failed HARQ decode of each code without export,
// then export with both codes, and then run the jobs of gate_smoke. The binary export burst
// (rate 1/2 from rv 1) leaves both ends of the circular buffer unsent, and the double-binary
// one starts at rv 3 and wraps. Each pair runs together on the two queues.

task test_gate_export();
  wk_top_job writebacks[$];
  wk_top_job exports[$];
  wk_top_job job;
  wk_top_packet pkt;
  int binary_e = e_for_rate(512, 1);
  int double_e = e_for_rate(512, 2, 1'b1);
  bus_setup(30, 10, 10, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 8);
  queue_setup(1, 8);
  service_on = 1'b1;

  // Write-backs without export
  for (int code = 0; code < 2; code++) begin
    int  e = e_for_rate(256, 2, code);
    real snr = snr_for(256, e, -4.0);
    pkt = new_packet(256, -1, code);
    job = harq_job(code, pkt, 2, e, 4, 1'b0, 1'b0, 1'b1, snr, ChanAwgn, -1, 0, 0);
    check(job.rec_written && !job.export_soft, $sformatf(
          "%s fails in the model and writes back without export", job.name()));
    post(job);
    writebacks.push_back(job);
  end
  wait_done(100_000);
  foreach (writebacks[n]) gate_known_bytes(writebacks[n]);

  // Exports
  job = export_decode(0, 512, binary_e, 1, 8, 1'b1, ChanAwgn, snr_for(512, binary_e, 4.0), 5, 1'b0,
                      0, 13);
  check(job.status == StatusOk, "binary export burst decodes in the model");
  check(!se_wraps(job), "binary export burst stays inside the circular buffer");
  exports.push_back(job);
  job = export_decode(1, 512, double_e, 3, 8, 1'b1, ChanAwgn, snr_for(512, double_e, 4.0), 22, 1'b1,
                      0, 41);
  check(job.status == StatusOk, "double-binary export burst decodes in the model");
  check(se_wraps(job), "double-binary export burst wraps the circular buffer");
  exports.push_back(job);
  foreach (exports[n]) post(exports[n]);
  wait_done(200_000);
  foreach (exports[n]) gate_known_bytes(exports[n]);

  // The smoke decode of test_smoke, then the double-binary pair
  job = decode_job(0, 6144, 3 * 6144 + 12, 0, 8, 1'b1, ChanAwgn, snr_for(6144, 3 * 6144 + 12, 2.0),
                   5);
  check(job.status == StatusOk, "smoke burst decodes in the model");
  post(job);
  wait_done(300_000);
  gate_known_bytes(job);
  gate_db_pair();
endtask

// Tests of the top-level testbench, methods of wk_top_env selected with +test=NAME

localparam int FaultBound = FaultBoundCycles;
localparam int OrderSlack = 200;

task run_test(input string name);
  case (name)
    "smoke": test_smoke();
    "random": test_random();
    "random_errors": test_random(1'b1);
    "corner": test_corner();
    "validation": test_validation();
    "errors": test_errors();
    "late_response": test_late_response();
    "write_pending": test_write_pending();
    "watchdog": test_watchdog();
    "queue_reset": test_queue_reset();
    "global_reset": test_global_reset();
    "interrupts": test_interrupts();
    "regmap": test_regmap();
    "ring_full": test_ring_full();
    "small_ring": test_small_ring();
    "arbitration": test_arbitration();
    "perf_6144": test_perf(6144, 6, 1.0);
    "perf_512": test_perf(512, 14, 0.45);
    default: begin
      bit found = 1'b0;
      run_test_harq(name, found);
      if (!found) run_test_encode(name, found);
      if (!found) run_test_cover(name, found);
      if (!found) run_test_order(name, found);
      if (!found) run_test_abort(name, found);
      if (!found) run_test_config(name, found);
      if (!found) run_test_db(name, found);
      if (!found) run_test_held(name, found);
      if (!found) run_test_held2(name, found);
      if (!found) run_test_gate(name, found);
      if (!found) run_test_lm(name, found);
      if (!found) run_test_lm2(name, found);
      if (!found) run_test_se(name, found);
      if (!found) run_test_se_fault(name, found);
      if (!found) run_test_se_abort(name, found);
      if (!found) run_test_se_interlock(name, found);
      if (!found) run_test_reset(name, found);
      if (!found) run_test_ro_stop(name, found);
      if (!found) run_test_ro_stop2(name, found);
      check(found, {"unknown test ", name});
    end
  endcase
endtask

`include "wk_top_tests_harq.svh"
`include "wk_top_tests_encode.svh"
`include "wk_top_tests_cover.svh"
`include "wk_top_tests_order.svh"
`include "wk_top_tests_abort.svh"
`include "wk_top_tests_config.svh"
`include "wk_top_tests_db.svh"
`include "wk_top_tests_held.svh"
`include "wk_top_tests_held2.svh"
`include "wk_top_tests_gate.svh"
`include "wk_top_tests_lm.svh"
`include "wk_top_tests_lm2.svh"
`include "wk_top_tests_se.svh"
`include "wk_top_tests_se_fault.svh"
`include "wk_top_tests_se_abort.svh"
`include "wk_top_tests_se_interlock.svh"
`include "wk_top_tests_reset.svh"
`include "wk_top_tests_ro_stop.svh"
`include "wk_top_tests_ro_stop2.svh"

// Common tasks

function wk_top_fault add_fault(bit is_write, addr_t lo, addr_t hi, int nth, logic [1:0] resp,
                                int hold = 0);
  wk_top_fault fault = new(is_write, lo, hi, nth, resp, hold);
  faults.push_back(fault);
  return fault;
endfunction

// Moves a job's burst and output buffer to new addresses
function void relocate(wk_top_job job, addr_t in_addr, addr_t out_addr);
  for (int i = 0; i < job.e; i++)
  mem_write_byte(in_addr + addr_t'(i), mem_read_byte(job.in_addr + addr_t'(i)));
  job.in_addr  = in_addr;
  job.out_addr = out_addr;
  allow(out_addr, job.out_bytes);
endfunction

// A job that must fail validation, with no burst in memory
function wk_top_job invalid_job(int q, logic [7:0] code);
  wk_top_job job = new_job(q, 1088, 2 * 1088, 0, 4, 1'b0);
  job.status = StatusDescInvalid;
  job.detail = code;
  job.flags = '0;
  job.half_iters = '0;
  job.crc_rem = '0;
  job.check_output = 1'b0;
  return job;
endfunction

// Fault-to-record time of a stopped job, against the bound or the older job's record
function void check_bound(wk_top_job job, longint unsigned fault_cycle, wk_top_job older = null);
  longint unsigned written = record_cycle(job.queue, job.index);
  longint unsigned limit = fault_cycle + FaultBound;
  string how = "";
  if (older != null) begin
    longint unsigned older_written = record_cycle(older.queue, older.index);
    if (older_written + OrderSlack > limit) limit = older_written + OrderSlack;
    how = $sformatf(", older job written at %0d", older_written);
  end
  check(written != 0 && fault_cycle != 0 && written <= limit, $sformatf(
        "%s: fault at %0d, record written at %0d, limit %0d%s",
        job.name(),
        fault_cycle,
        written,
        limit,
        how
        ));
  if (written != 0 && written > fault_cycle) begin
    note($sformatf("%s: record %0d cycles after the fault%s", job.name(), written - fault_cycle, how
         ));
  end
endfunction

// Waits until every held response has been released
task wait_released();
  longint unsigned latest = 0;
  foreach (faults[i]) if (faults[i].release_cycle > latest) latest = faults[i].release_cycle;
  while (cycle < latest + 100) @(posedge vif.clk);
endtask

task tbl_commit(input int index, input int p, input int q[4], output logic [31:0] result,
                input bit bank = 1'b0);
  longint unsigned start;
  logic [31:0] value;
  int cf;
  int ok;
  reg_write(RegTblIndex, index | (int'(bank) << 7));
  reg_write(RegTblP, p);
  reg_write(RegTblQ01, q[0] | (q[1] << 16));
  reg_write(RegTblQ23, q[2] | (q[3] << 16));
  reg_write(RegTblCommit, 1);
  start = lite.aw_cycle;
  do begin
    reg_read(RegTblCommit, result);
  end while (result[0] && cycle - start < 500);
  check(!result[0], $sformatf("table commit of entry %0d still busy after 500 cycles", index));
  if (bank) begin
    // A double-binary entry is contention-free exactly when it is a bijection
    ok = wk_top_db_tbl_check(KStep * (index + 1), p, q[0], q[1], q[2], q[3]);
    cf = ok;
  end else begin
    ok = wk_top_tbl_check(KStep * (index + 1), p, q[0], q[1], q[2], q[3], cf);
  end
  check(result[1] == (ok > 0) && result[2] == (ok > 0 && cf != 0), $sformatf(
        "%sentry %0d P=%0d Q=(%0d,%0d,%0d,%0d): commit reads OK=%0b CF=%0b, model %0d %0d",
        code_label(bank),
        index,
        p,
        q[0],
        q[1],
        q[2],
        q[3],
        result[1],
        result[2],
        ok,
        cf
        ));
  reg_read(RegTblRdP, value);
  check(value[12:0] == 13'(p) && value[16] == result[1] && value[17] == result[2], $sformatf(
        "%sentry %0d reads back %08h", code_label(bank), index, value));
  if (bank) begin
    db_tbl_p[index]  = p;
    db_tbl_q[index]  = q;
    db_tbl_ok[index] = result[1];
  end else begin
    tbl_p[index]  = p;
    tbl_q[index]  = q;
    tbl_ok[index] = result[1];
  end
endtask

task read_check(input int addr, input logic [31:0] mask, input logic [31:0] want,
                input string what);
  logic [31:0] value;
  reg_read(addr, value);
  check((value & mask) == (want & mask), $sformatf(
        "%s: 0x%03h reads %08h, expected %08h mask %08h", what, addr, value, want, mask));
endtask

// Waits for bits of a register, returning the cycle it was seen
task wait_bits(input int addr, input logic [31:0] mask, input logic [31:0] want, input int limit,
               input string what, output longint unsigned seen);
  logic [31:0] value;
  longint unsigned start = cycle;
  do begin
    reg_read(addr, value);
  end while ((value & mask) != want && cycle - start < limit);
  seen = cycle;
  check((value & mask) == want, $sformatf(
        "%s: 0x%03h reads %08h after %0d cycles", what, addr, value, limit));
endtask

// Smoke: one long decode from descriptor to record

task test_smoke();
  wk_top_job job;
  block_enable();
  queue_setup(0, 8);
  service_on = 1'b1;
  job = decode_job(0, 6144, 3 * 6144 + 12, 0, 8, 1'b1, ChanAwgn, snr_for(6144, 3 * 6144 + 12, 2.0),
                   5);
  check(job.status == StatusOk, "smoke burst decodes in the model");
  post(job);
  wait_done(300_000);
endtask

// Random decode jobs on every queue with backpressure and random latency

task test_random(input bit with_faults = 1'b0);
  int jobs_per_queue = 10;
  int posters;
  wk_top_job faulted[$];
  wk_top_job older_jobs[$];
  wk_top_fault causes[$];
  void'($value$plusargs("jobs=%d", jobs_per_queue));
  bus_setup($urandom_range(10, 80), $urandom_range(40), $urandom_range(30), 3);
  note($sformatf(
       "read latency %0d, backpressure %0d%%, response gaps %0d%%",
       read_latency,
       backpressure_pct,
       response_gap_pct
       ));
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) begin
    int strict = $urandom_range(1);
    int prio = strict != 0 ? 32'h101 : 32'h100 * $urandom_range(1, 4);
    // Rings with room for every record when faults are timed, since a full ring holds records back
    queue_setup(q, with_faults ? 16 : $urandom_range(3, 12), prio);
  end
  service_on = 1'b1;
  posters = NumQueues;
  for (int q = 0; q < NumQueues; q++) begin
    fork
      automatic int qq = q;
      begin
        for (int n = 0; n < jobs_per_queue; n++) begin
          int roll = $urandom_range(99);
          int k = roll < 30 ? 256 : roll < 55 ? 320 : roll < 82 ? 1088 : roll < 94 ? 6144 : 8192;
          wk_top_job job;
          int kind;
          if (qq == 0 && n == 0) begin
            // rv=3 with the whole buffer, so the burst wraps to position 0
            bit code = db_pct != 0;
            job = decode_job(qq, 320, ncb(320, code), 3, 4, 1'b1, ChanAwgn,
                             snr_for(320, ncb(320, code), 1.5), 3, code);
          end else begin
            if (qq == 2 && n == 3) alloc_next = 48'h7FF0_0000_0000;
            kind = $urandom_range(99);
            job = kind < 25 ? random_harq(qq, k) : kind < 40 ? random_encode_job(qq) :
                random_decode(qq, k);
          end
          if (with_faults && n > 0 && $urandom_range(99) < 20) begin
            logic [1:0] resp = $urandom_range(1) ? AxiRespSlvErr : AxiRespDecErr;
            wk_top_fault fault = harq_fault(job, resp);
            if (fault == null) fault = encode_fault(job, resp);
            if (fault == null)
              case ($urandom_range(
                  2
              ))
                0: begin
                  expect_fault(job, StatusDmaReadError, PhaseDescriptor, 1'b0);
                  job.expect_tag = 1'b0;
                  fault = add_fault(
                      1'b0,
                      dq_base[qq] + addr_t'(dq_tail[qq] * DescBytes),
                      dq_base[qq] + addr_t'((dq_tail[qq] + 1) * DescBytes),
                      1,
                      resp
                  );
                end
                1: begin
                  expect_fault(job, StatusDmaReadError, PhaseLlrRead, 1'b0);
                  fault = add_fault(1'b0, job.in_addr, job.in_addr + addr_t'(job.e),
                                    $urandom_range(1, 2), resp);
                end
                default: begin
                  expect_fault(job, StatusDmaWriteError, PhaseOutputWrite, 1'b1);
                  fault =
                      add_fault(1'b1, job.out_addr, job.out_addr + addr_t'(job.out_bytes), 1, resp);
                end
              endcase
            // A stopped job writes no record header, but one stopped in its output may have
            // finished its write-back already
            job.rec_written = 1'b0;
            if (job.detail == PhaseOutputWrite) job.rec_check = 1'b0;
            if (job.combine && job.detail != PhaseDescriptor) job.flag_mask[FlagSbDiscarded] = 1'b0;
            faulted.push_back(job);
            older_jobs.push_back(pending[qq].size() != 0 ? pending[qq][$] : null);
            causes.push_back(fault);
          end
          post(job);
          repeat ($urandom_range(400)) @(posedge vif.clk);
        end
        posters--;
      end
    join_none
  end
  while (posters != 0) @(posedge vif.clk);
  wait_done(600_000);
  foreach (faulted[i]) begin
    check(causes[i].fired, $sformatf("%s: fault never reached the bus", faulted[i].name()));
    check_bound(faulted[i], causes[i].fire_cycle, older_jobs[i]);
  end
  note($sformatf("%0d jobs stopped on an injected error", faulted.size()));
endtask

// Corner cases of the requirements

task test_corner();
  wk_top_job job;
  bus_setup(20, 10, 5, 2);
  block_enable();
  queue_setup(0, 16);
  queue_setup(1, 16);
  service_on = 1'b1;

  // Smallest K at both ends of the rate range
  post(decode_job(0, 256, 3 * 256 + 12, 0, 16, 1'b1, ChanAwgn, snr_for(256, 780, 2.0), 1));
  post(decode_job(0, 256, e_for_rate(256, 4), 1, 8, 1'b0, ChanAwgn, snr_for(256, 308, 3.0), 31));

  // Spec example: K=256, rv=3, E=308 covers 585..779 and then 0..112
  post(decode_job(1, 256, 308, 3, 8, 1'b1, ChanAwgn, snr_for(256, 308, 3.0), 17));

  // Erased burst
  job = decode_job(1, 1088, 2 * 1088, 0, 4, 1'b1, ChanZero, 0.0, 9);
  check(job.status == StatusCrcFail, "erased burst fails its CRC in the model");
  post(job);

  // Wrap with rv=2 over the whole buffer, one iteration
  post(decode_job(0, 1088, 3 * 1088 + 12, 2, 1, 1'b0, ChanAwgn, snr_for(1088, 3276, 2.0), 60));

  // Saturated and random bytes, including -128
  post(decode_job(1, 320, 2 * 320, 1, 3, 1'b0, ChanSaturated, 0.0, 2));
  post(decode_job(0, 320, 2 * 320, 0, 3, 1'b0, ChanRandom, 0.0, 33));

  // Buffers that end exactly at the top of the address space
  job = decode_job(1, 320, 2 * 320, 0, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 0);
  relocate(job, 48'hFFFF_FFFF_FFFF - addr_t'(job.e) + 1,
           48'hFFFF_FFFF_FFFF - addr_t'(job.out_bytes) + 1);
  post(job);

  // Last entry of the table at the largest K
  post(decode_job(0, 8192, e_for_rate(8192, 4), 0, 3, 1'b1, ChanAwgn, snr_for(8192, 9831, 2.0), 13
       ));
  wait_done(400_000);
endtask


// Descriptor validation and table entries

task test_validation();
  wk_top_job job;
  logic [31:0] result;
  int p;
  int q[4];
  // Reserved bits as {bit, word}
  logic [15:0] reserved_bits[10] = '{
      {8'd15, 8'd0},
      {8'd21, 8'd0},
      {8'd28, 8'd0},
      {8'd14, 8'd1},
      {8'd15, 8'd2},
      {8'd8, 8'd3},
      {8'd16, 8'd5},
      {8'd31, 8'd7},
      {8'd0, 8'd8},
      {8'd31, 8'd15}
  };
  bus_setup(20, 5, 5, 2);
  block_enable();
  queue_setup(0, 64);
  queue_setup(2, 8);
  service_on = 1'b1;

  // One case for each field code, then two that break several fields
  job = invalid_job(0, FieldOpcode);
  job.opcode = 8'h00;
  post(job);
  job = invalid_job(0, FieldOpcode);
  job.opcode = 8'h03;
  post(job);
  job   = invalid_job(0, FieldK);
  job.k = 192;
  post(job);
  job   = invalid_job(0, FieldK);
  job.k = 8256;
  job.e = 2 * 8256;
  post(job);
  job   = invalid_job(0, FieldK);
  job.k = 1100;
  post(job);
  job   = invalid_job(0, FieldE);
  job.e = (6 * 1088 + 4) / 5 - 1;
  post(job);
  job   = invalid_job(0, FieldE);
  job.e = 3 * 1088 + 13;
  post(job);
  job = invalid_job(0, FieldRv);
  job.rv = 4;
  post(job);
  job = invalid_job(0, FieldRv);
  job.rv = 15;
  post(job);
  job = invalid_job(0, FieldIterations);
  job.max_iter = 0;
  post(job);
  job = invalid_job(0, FieldIterations);
  job.max_iter = 17;
  post(job);
  job = invalid_job(0, FieldHarq);
  job.harq = 1'b1;
  post(job);
  job = invalid_job(0, FieldHarq);
  job.combine = 1'b1;
  post(job);
  job = invalid_job(0, FieldHarq);
  job.opcode = OpEncode;
  job.combine = 1'b1;
  post(job);
  foreach (reserved_bits[i]) begin
    job = invalid_job(0, FieldReserved);
    job.extra_word[reserved_bits[i][7:0]] = 32'(1) << reserved_bits[i][15:8];
    post(job);
  end
  job = invalid_job(0, FieldReserved);
  job.opcode = OpEncode;
  job.max_iter = 0;
  job.extra_word[9] = 32'h0000_0100;
  post(job);
  job = invalid_job(0, FieldAddress);
  job.in_addr = 48'hFFFF_FFFF_FFFF - addr_t'(job.e) + 2;
  post(job);
  job = invalid_job(0, FieldAddress);
  job.out_addr = 48'hFFFF_FFFF_FFFF - addr_t'(job.out_bytes) + 2;
  post(job);
  job = invalid_job(0, FieldK);
  job.k = 192;
  job.extra_word[8] = 32'h1;
  post(job);
  job = invalid_job(0, FieldE);
  job.e = 3 * 1088 + 13;
  job.rv = 5;
  job.max_iter = 0;
  post(job);
  wait_done(100_000);

  // A non-bijective entry for K=512, then the default again
  tbl_commit(7, 2, '{0, 1, 2, 3}, result);
  check(!result[1], "P=2 commits as not a bijection");
  job = new_job(2, 512, 2 * 512, 0, 4, 1'b1);
  job.status = StatusTableInvalid;
  job.detail = '0;
  job.flags = '0;
  job.half_iters = '0;
  job.crc_rem = '0;
  job.check_output = 1'b0;
  post(job);
  wait_done(50_000);
  void'(wk_top_tbl_default(7, p, q[0], q[1], q[2], q[3]));
  tbl_commit(7, p, q, result);
  post(decode_job(2, 512, 2 * 512, 0, 4, 1'b1, ChanAwgn, snr_for(512, 1024, 2.0), 4));
  wait_done(100_000);

  // Bijective but not contention-free: serialized and flagged
  tbl_commit(127, 1, '{0, 1, 3, 0}, result);
  check(result[1] && !result[2], "K=8192 P=1 Q=(0,1,3,0) commits as OK and not CF");
  job = decode_job(2, 8192, 2 * 8192, 1, 8, 1'b1, ChanAwgn, snr_for(8192, 16384, 1.5), 11);
  check(job.flags[FlagIlConflict], "model flags the K=8192 entry as a conflict");
  post(job);
  wait_done(300_000);
  void'(wk_top_tbl_default(127, p, q[0], q[1], q[2], q[3]));
  tbl_commit(127, p, q, result);
endtask


// Error responses, timeouts and a failed record write

task test_errors();
  wk_top_job job;
  wk_top_job older;
  wk_top_job desc_job;
  wk_top_job llr_job;
  wk_top_job pending_job;
  wk_top_job out_job;
  wk_top_job cpl_job;
  wk_top_job late_job;
  wk_top_fault desc_fault;
  wk_top_fault llr_fault;
  wk_top_fault pending_fault;
  wk_top_fault out_fault;
  wk_top_fault cpl_fault;
  longint unsigned seen;
  longint unsigned last;
  logic [31:0] value;
  int wdog = WdogLimitReset;

  bus_setup(30, 10, 5, 2);
  block_enable();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 16, 32'h100, 1, 0, 32'h0);
  service_on = 1'b1;

  // Queue 0: SLVERR on the second descriptor
  post(decode_job(0, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 3));
  desc_job = decode_job(0, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 7);
  expect_fault(desc_job, StatusDmaReadError, PhaseDescriptor, 1'b0);
  desc_job.expect_tag = 1'b0;
  desc_fault = add_fault(
      1'b0,
      dq_base[0] + addr_t'(dq_tail[0] * DescBytes),
      dq_base[0] + addr_t'((dq_tail[0] + 1) * DescBytes),
      1,
      AxiRespSlvErr
  );
  post(desc_job);
  post(decode_job(0, 320, 2 * 320, 0, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 9));

  // Queue 1: DECERR on the second LLR burst
  llr_job = decode_job(1, 1088, 3 * 1088 + 12, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 3276, 2.0), 21);
  expect_fault(llr_job, StatusDmaReadError, PhaseLlrRead, 1'b0);
  llr_fault =
      add_fault(1'b0, llr_job.in_addr, llr_job.in_addr + addr_t'(llr_job.e), 2, AxiRespDecErr);
  post(llr_job);
  post(decode_job(1, 256, 3 * 256 + 12, 0, 4, 1'b1, ChanAwgn, snr_for(256, 780, 2.0), 22));

  // Queue 3: SLVERR on the first output burst
  out_job = decode_job(3, 1088, 2 * 1088, 0, 4, 1'b1, ChanRandom, 0.0, 5);
  expect_fault(out_job, StatusDmaWriteError, PhaseOutputWrite, 1'b1);
  out_fault = add_fault(1'b1, out_job.out_addr, out_job.out_addr + addr_t'(out_job.out_bytes), 1,
                        AxiRespSlvErr);
  post(out_job);
  post(decode_job(3, 320, 2 * 320, 0, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 6));
  wait_done(200_000);
  check_bound(desc_job, desc_fault.fire_cycle);
  check_bound(llr_job, llr_fault.fire_cycle);
  check_bound(out_job, out_fault.fire_cycle);

  // Queue 2: SLVERR on the first LLR burst behind a long decode
  older = decode_job(2, 6144, 3 * 6144 + 12, 0, 4, 1'b0, ChanAwgn, snr_for(6144, 18444, 2.0), 0);
  post(older);
  pending_job = decode_job(2, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 1);
  expect_fault(pending_job, StatusDmaReadError, PhaseLlrRead, 1'b0);
  pending_fault = add_fault(1'b0, pending_job.in_addr, pending_job.in_addr + addr_t'(pending_job.e),
                            1, AxiRespSlvErr);
  post(pending_job);
  wait_done(200_000);
  check(pending_fault.fire_cycle < record_cycle(2, older.index), $sformatf(
        "LLR error at %0d lands while the older job runs (written at %0d)",
        pending_fault.fire_cycle,
        record_cycle(
            2, older.index
        )
        ));
  check_bound(pending_job, pending_fault.fire_cycle, older);

  // Held LLR responses end in TIMEOUT, alone and behind a long decode
  reg_write(RegWdogLimit, wdog);
  late_job = decode_job(1, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 8);
  expect_fault(late_job, StatusTimeout, PhaseLlrRead, 1'b0);
  llr_fault = add_fault(1'b0, late_job.in_addr, late_job.in_addr + addr_t'(late_job.e), 2,
                        AxiRespOkay, 3 * wdog);
  post(late_job);
  wait_done(100_000);
  wait_released();
  older = decode_job(2, 6144, 3 * 6144 + 12, 0, 4, 1'b0, ChanAwgn, snr_for(6144, 18444, 2.0), 0);
  post(older);
  pending_job = decode_job(2, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 1);
  expect_fault(pending_job, StatusTimeout, PhaseLlrRead, 1'b0);
  pending_fault = add_fault(
      1'b0,
      pending_job.in_addr,
      pending_job.in_addr + addr_t'(pending_job.e),
      2,
      AxiRespOkay,
      3 * wdog
  );
  post(pending_job);
  wait_done(200_000);
  wait_released();
  foreach (finished[i]) begin
    if (finished[i] == late_job || finished[i] == pending_job) begin
      wk_top_fault fault = finished[i] == late_job ? llr_fault : pending_fault;
      longint unsigned written = record_cycle(finished[i].queue, finished[i].index);
      last = fault.last_beat_before(written);
      check(last != 0 && written >= last + longint'(wdog), $sformatf(
            "%s: TIMEOUT record at %0d, only %0d cycles after the last beat at %0d",
            finished[i].name(),
            written,
            written - last,
            last
            ));
      check_bound(finished[i], last + longint'(wdog), finished[i] == pending_job ? older : null);
      if (finished[i] == pending_job) begin
        check(last + longint'(wdog) < record_cycle(2, older.index), $sformatf(
              "TIMEOUT at %0d lands while the older job runs (written at %0d)",
              last + longint'(wdog),
              record_cycle(
                  2, older.index
              )
              ));
      end
    end
  end

  // Queue 3: DECERR on a record write puts the queue in ERROR
  cpl_job = decode_job(3, 256, 3 * 256 + 12, 0, 4, 1'b1, ChanAwgn, snr_for(256, 780, 2.0), 2);
  cpl_fault = add_fault(1'b1, record_addr(3, dq_tail[3]), record_addr(3, dq_tail[3]) + CplBytes, 1,
                        AxiRespDecErr);
  queue_polled[3] = 1'b0;
  post(cpl_job);
  post(decode_job(3, 256, 3 * 256 + 12, 0, 4, 1'b1, ChanAwgn, snr_for(256, 780, 2.0), 3));
  post(decode_job(0, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 4));
  wait_bits(qreg(3, QrStatus), 32'h2, 32'h2, 20_000, "queue 3 ERROR after a failed record write",
            seen);
  check(cpl_fault.fired && seen <= cpl_fault.fire_cycle + FaultBound, $sformatf(
        "queue 3 ERROR seen at %0d, record write failed at %0d", seen, cpl_fault.fire_cycle));
  read_check(qreg(3, QrStatus), 32'h3, 32'h2, "queue 3 inactive in ERROR");
  read_check(qreg(3, QrIntCause), 32'h4, 32'h4, "queue 3 INT_CAUSE.ERROR");
  check(vif.irq[3] === 1'b1, "irq[3] high for ERROR");
  wait_done(100_000);
  repeat (3000) @(posedge vif.clk);
  reg_read(qreg(3, QrCqProd), value);
  check(int'(value[11:0]) == cq_cons[3], $sformatf(
        "queue 3 in ERROR moved CQ_PROD to %0d past %0d", value[11:0], cq_cons[3]));

  // Queue reset clears the ERROR and the queue runs again
  reg_write(qreg(3, QrCtrl), 32'h2);
  wait_bits(qreg(3, QrStatus), 32'hC, 32'h4, 20_000, "queue 3 reset done", seen);
  read_check(qreg(3, QrStatus), 32'h2, 32'h0, "queue 3 ERROR cleared by reset");
  queue_cleared(3);
  reg_write(qreg(3, QrIntCause), 32'hF);
  reg_write(qreg(3, QrCtrl), 32'h1);
  queue_polled[3] = 1'b1;
  post(decode_job(3, 320, 2 * 320, 0, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 8));
  wait_done(100_000);
endtask

// A late LLR response of a timed-out job must not hurt the next job

task test_late_response();
  wk_top_job first;
  wk_top_job second;
  wk_top_fault hold;
  int wdog = WdogLimitReset;
  bus_setup(20, 0, 0, 2);
  block_enable();
  queue_setup(0, 8);
  queue_setup(1, 8);
  service_on = 1'b1;
  reg_write(RegWdogLimit, wdog);
  first = decode_job(0, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 12);
  expect_fault(first, StatusTimeout, PhaseLlrRead, 1'b0);
  hold = add_fault(1'b0, first.in_addr, first.in_addr + addr_t'(first.e), 2, AxiRespOkay,
                   wdog + wdog / 2);
  post(first);

  // A long burst, so the late response lands while this job loads
  second = decode_job(0, 6144, 3 * 6144 + 12, 0, 4, 1'b1, ChanAwgn, snr_for(6144, 18444, 2.0), 13);
  post(second);
  post(decode_job(1, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 14));
  wait_done(100_000);
  check(hold.fired && hold.release_cycle > record_cycle(0, first.index), $sformatf(
        "held response released at %0d, after the TIMEOUT record at %0d",
        hold.release_cycle,
        record_cycle(
            0, first.index
        )
        ));
  begin
    longint unsigned first_read = 0;
    longint unsigned last_read = 0;
    foreach (ar_events[i]) begin
      if (ar_events[i].addr >= second.in_addr &&
          ar_events[i].addr < second.in_addr + addr_t'(second.e)) begin
        if (first_read == 0) first_read = ar_events[i].cycle;
        last_read = ar_events[i].cycle;
      end
    end
    check(hold.release_cycle > first_read && hold.release_cycle < last_read, $sformatf(
          "late response at %0d, next job reads its burst from %0d to %0d",
          hold.release_cycle,
          first_read,
          last_read
          ));
  end
endtask

// TIMEOUT with an output write response still outstanding

task test_write_pending();
  wk_top_job job;
  wk_top_fault hold;
  longint unsigned written;
  longint unsigned drained;
  logic [31:0] value;
  int wdog = WdogLimitReset;
  bus_setup(20, 0, 0, 2);
  block_enable();
  queue_setup(0, 8);
  service_on = 1'b1;
  reg_write(RegWdogLimit, wdog);
  job = decode_job(0, 1088, 2 * 1088, 0, 4, 1'b1, ChanRandom, 0.0, 19);
  expect_fault(job, StatusTimeout, PhaseOutputWrite, 1'b1);
  job.flags[FlagWritesPending] = 1'b1;
  hold = add_fault(1'b1, job.out_addr, job.out_addr + addr_t'(job.out_bytes), 1, AxiRespOkay,
                   4 * wdog);
  post(job);
  wait_done(100_000);
  written = record_cycle(0, job.index);
  check(hold.fired && written != 0 && written < hold.release_cycle, $sformatf(
        "TIMEOUT record at %0d, held B response released at %0d", written, hold.release_cycle));
  reg_read(RegWrDrain, value);
  if (cycle < hold.release_cycle) begin
    check(value[3:0] != 0, $sformatf("WR_DRAIN reads %0d while a B response is held", value[3:0]));
  end
  wait_bits(RegWrDrain, 32'hF, 32'h0, 8 * wdog, "WR_DRAIN back to 0", drained);
  check(drained + 2 >= hold.release_cycle, $sformatf(
        "WR_DRAIN read 0 at %0d, before the held response at %0d", drained, hold.release_cycle));
  post(decode_job(0, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 20));
  wait_done(100_000);
endtask

// The watchdog must not count while jobs wait for the decoder

task test_watchdog();
  bus_setup(20, 10, 5, 2);
  block_enable();
  read_check(RegWdogLimit, 32'hFFFF, WdogLimitReset, "WDOG_LIMIT reset value");
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;
  post(decode_job(0, 8192, 3 * 8192 + 12, 0, 16, 1'b0, ChanAwgn, snr_for(8192, 24588, 1.0), 1));
  repeat (200) @(posedge vif.clk);
  for (int n = 0; n < 3; n++) begin
    for (int q = 0; q < NumQueues; q++) begin
      int k = (n + q) % 2 == 0 ? 256 : 1088;
      post(decode_job(q, k, 2 * k, n % 4, 4, 1'b1, ChanAwgn, snr_for(k, 2 * k, 2.0), 8 * n + q));
    end
  end
  wait_done(400_000);
endtask

// Reset of one queue in the middle of a decode

task test_queue_reset();
  wk_top_job victim;
  longint unsigned reset_cycle;
  longint unsigned done_cycle;
  longint unsigned seen;
  logic [31:0] value;
  bus_setup(20, 10, 5, 2);
  block_enable();
  queue_setup(0, 8, 32'h100, 1, 0, 32'h7);
  queue_setup(1, 8);
  queue_setup(2, 8);
  service_on = 1'b1;

  victim = decode_job(0, 6144, 3 * 6144 + 12, 0, 6, 1'b0, ChanAwgn, snr_for(6144, 18444, 2.0), 7);
  post(victim);
  post(decode_job(0, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 2));
  post(decode_job(0, 256, 2 * 256, 0, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 2));
  for (int n = 0; n < 3; n++) begin
    post(decode_job(1, 1088, 2 * 1088, n, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), n));
    post(decode_job(2, 320, 3 * 320 + 12, n, 4, 1'b1, ChanAwgn, snr_for(320, 972, 2.0), 9 + n));
  end

  // Reset while the long job decodes
  repeat (5000) @(posedge vif.clk);
  reg_read(qreg(0, QrStatus), value);
  check(value[15:8] != 0, $sformatf(
        "queue 0 has jobs in flight before the reset (STATUS %08h)", value));
  queue_polled[0] = 1'b0;
  reg_write(qreg(0, QrCtrl), 32'h3);
  reset_cycle = lite.aw_cycle;
  reg_read(qreg(0, QrCtrl), value);
  check(value[1] || vif.irq[0], $sformatf("CTRL.RESET reads %0b while the reset runs", value[1]));

  // Access in the first cycle after the reset ends
  service_stop();
  lite.delay_max = 0;
  while (vif.irq[0] !== 1'b1 && cycle - reset_cycle < 50_000) @(posedge vif.clk);
  done_cycle = cycle;
  reg_write(qreg(0, QrCtrl), 32'h1);
  check(vif.irq[0] === 1'b1, "queue 0 reset finished with RESET_DONE");
  check(done_cycle <= reset_cycle + longint'(FaultBound), $sformatf(
        "queue 0 reset in mid decode took %0d cycles", done_cycle - reset_cycle));
  note($sformatf("queue 0 reset took %0d cycles", done_cycle - reset_cycle));
  lite.delay_max = 2;
  service_on = 1'b1;
  read_check(qreg(0, QrCtrl), 32'h3, 32'h1, "ENABLE written right after the reset");
  read_check(qreg(0, QrStatus), 32'hF, 32'h5, "queue 0 ACTIVE and RESET_DONE after the reset");
  read_check(qreg(0, QrDqHead), 32'hFFF, 0, "DQ_HEAD cleared");
  read_check(qreg(0, QrDqTail), 32'hFFF, 0, "DQ_TAIL cleared");
  read_check(qreg(0, QrCqProd), 32'hFFF, 0, "CQ_PROD cleared");
  read_check(qreg(0, QrCqCons), 32'hFFF, 0, "CQ_CONS cleared");
  read_check(qreg(0, QrDqSize), 32'h1FFF, 8, "DQ_SIZE kept");
  read_check(qreg(0, QrIntMask), 32'hF, 32'h7, "INT_MASK kept");
  read_check(qreg(0, QrIntCause), 32'hF, 32'h8, "INT_CAUSE.RESET_DONE");
  read_check(RegWrDrain, 32'hF, 32'h0, "WR_DRAIN after a reset with no output write open");
  check(records_written_since(0, reset_cycle) == 0, $sformatf(
        "%0d records of queue 0 written after its reset", records_written_since(0, reset_cycle)));
  reg_write(qreg(0, QrStatus), 32'h4);
  reg_write(qreg(0, QrIntCause), 32'h8);
  read_check(qreg(0, QrStatus), 32'h4, 32'h0, "RESET_DONE cleared by W1C");
  repeat (2) @(posedge vif.clk);
  check(vif.irq[0] === 1'b0, "irq[0] low after W1C");

  // The queue runs again from entry 0
  queue_cleared(0);
  queue_polled[0] = 1'b1;
  post(decode_job(0, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 30));
  wait_done(200_000);
endtask

// Global reset under traffic and an access in the first cycle after it

task test_global_reset();
  logic [31:0] id_value;
  logic [1:0] resp;
  longint unsigned release_cycle;
  bus_setup(20, 10, 5, 2);
  block_enable();
  for (int q = 0; q < 3; q++) queue_setup(q, 8);
  service_on = 1'b1;
  for (int n = 0; n < 3; n++) begin
    for (int q = 0; q < 3; q++) begin
      int k = q == 0 ? 6144 : 1088;
      post(decode_job(q, k, 2 * k, 0, 4, 1'b0, ChanAwgn, snr_for(k, 2 * k, 2.0), n + q));
    end
  end
  repeat (6000) @(posedge vif.clk);
  service_stop();
  check(jobs_pending() != 0, "jobs still in flight at the reset");
  for (int q = 0; q < NumQueues; q++) begin
    queue_cleared(q);
    queue_polled[q] = 1'b0;
  end

  vif.rst_n <= 1'b0;
  repeat (10) @(posedge vif.clk);
  vif.rst_n <= 1'b1;
  @(posedge vif.clk);
  release_cycle  = vif.edges;
  lite.delay_max = 0;
  fork
    lite.read32(RegId, id_value, resp);
    reg_write(RegWdogLimit, 32'd1500);
  join
  check(resp == AxiRespOkay && id_value == BlockId, $sformatf(
        "ID read right after reset: %08h resp %0d", id_value, resp));
  note($sformatf(
       "first register read accepted %0d cycles after reset", lite.ar_cycle - release_cycle));
  check(lite.ar_cycle == release_cycle + 1,
        "register read accepted in the first cycle after reset");
  lite.delay_max = 2;
  read_check(RegWdogLimit, 32'hFFFF, 32'd1500, "WDOG_LIMIT written right after reset");
  read_check(RegCtrl, 32'h1, 32'h0, "CTRL reset");
  for (int q = 0; q < NumQueues; q++) begin
    read_check(qreg(q, QrCtrl), 32'h3, 32'h0, "queue CTRL reset");
    read_check(qreg(q, QrDqHead), 32'hFFF, 32'h0, "DQ_HEAD reset");
    read_check(qreg(q, QrCqProd), 32'hFFF, 32'h0, "CQ_PROD reset");
    read_check(qreg(q, QrDqSize), 32'h1FFF, 32'h0, "DQ_SIZE reset");
  end
  repeat (100) @(posedge vif.clk);
  read_check(RegStatus, 32'h3, 32'h1, "block IDLE after reset");

  // A new job after the reset
  tbl_reset();
  b_events.delete();
  for (int q = 0; q < NumQueues; q++) consumed[q] = 0;
  block_enable();
  queue_setup(1, 4);
  service_on = 1'b1;
  post(decode_job(1, 1088, 2 * 1088, 2, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 5));
  wait_done(100_000);
endtask

// Interrupt causes, coalescing and masks

task test_interrupts();
  longint unsigned written;
  longint unsigned rise;
  wk_top_job job;
  wk_top_fault fault;
  longint unsigned seen;
  bus_setup(20, 0, 0, 1);
  block_enable();
  queue_setup(1, 16, 32'h100, 3, 0, 32'h0);
  queue_setup(2, 16, 32'h100, 8, 400, 32'h0);
  queue_setup(3, 16, 32'h100, 1, 0, 32'hF);
  service_on = 1'b1;

  // Count of three
  for (int n = 0; n < 2; n++) post(decode_job(1, 256, 512, 0, 2, 1'b1, ChanAwgn, 3.0, n));
  wait_done(50_000);
  repeat (50) @(posedge vif.clk);
  check(vif.irq[1] === 1'b0, "irq[1] low after two of three records");
  read_check(qreg(1, QrIntCause), 32'hF, 32'h0, "no cause after two records");
  post(decode_job(1, 256, 512, 0, 2, 1'b1, ChanAwgn, 3.0, 2));
  wait_done(50_000);
  repeat (10) @(posedge vif.clk);
  check(vif.irq[1] === 1'b1, "irq[1] high after three records");
  read_check(qreg(1, QrIntCause), 32'hF, 32'h1, "INT_CAUSE.COUNT after three records");
  reg_write(qreg(1, QrIntCause), 32'h1);
  repeat (2) @(posedge vif.clk);
  check(vif.irq[1] === 1'b0, "irq[1] low after W1C of COUNT");
  for (int n = 0; n < 3; n++) post(decode_job(1, 256, 512, 0, 2, 1'b1, ChanAwgn, 3.0, 3 + n));
  wait_done(50_000);
  repeat (10) @(posedge vif.clk);
  read_check(qreg(1, QrIntCause), 32'hF, 32'h1, "COUNT again after three more records");

  // Mask and unmask a pending cause
  reg_write(qreg(1, QrIntMask), 32'h1);
  repeat (2) @(posedge vif.clk);
  check(vif.irq[1] === 1'b0, "irq[1] low with COUNT masked");
  reg_write(qreg(1, QrIntMask), 32'h0);
  repeat (2) @(posedge vif.clk);
  check(vif.irq[1] === 1'b1, "irq[1] high again when unmasked");
  reg_write(qreg(1, QrIntCause), 32'h1);

  // Timer of 400 cycles from the first record
  job = decode_job(2, 256, 512, 0, 2, 1'b1, ChanAwgn, 3.0, 9);
  post(job);
  while (record_cycle(2, job.index) == 0 && cycle < 1_000_000) @(posedge vif.clk);
  written = record_cycle(2, job.index);
  while (vif.irq[2] !== 1'b1 && cycle - written < 2000) @(posedge vif.clk);
  rise = cycle;
  check(rise >= written + 400 - 4 && rise <= written + 400 + 40, $sformatf(
        "timer interrupt %0d cycles after the record, COAL_TIMER 400", rise - written));
  read_check(qreg(2, QrIntCause), 32'hF, 32'h2, "INT_CAUSE.TIMER");
  wait_done(50_000);
  reg_write(qreg(2, QrIntCause), 32'h2);

  // ERROR cause, masked at first
  job = decode_job(3, 256, 512, 0, 2, 1'b1, ChanAwgn, 3.0, 10);
  fault = add_fault(1'b1, record_addr(3, dq_tail[3]), record_addr(3, dq_tail[3]) + CplBytes, 1,
                    AxiRespSlvErr);
  queue_polled[3] = 1'b0;
  post(job);
  wait_bits(qreg(3, QrIntCause), 32'h4, 32'h4, 50_000, "INT_CAUSE.ERROR", seen);
  check(vif.irq[3] === 1'b0, "irq[3] low with every cause masked");
  reg_write(qreg(3, QrIntMask), 32'hB);
  repeat (2) @(posedge vif.clk);
  check(vif.irq[3] === 1'b1, "irq[3] high with ERROR unmasked");

  // RESET_DONE cause
  reg_write(qreg(3, QrIntMask), 32'h7);
  reg_write(qreg(3, QrCtrl), 32'h2);
  wait_bits(qreg(3, QrIntCause), 32'h8, 32'h8, 50_000, "INT_CAUSE.RESET_DONE", seen);
  check(vif.irq[3] === 1'b1, "irq[3] high for RESET_DONE");
  reg_write(qreg(3, QrIntCause), 32'hF);
  repeat (2) @(posedge vif.clk);
  check(vif.irq[3] === 1'b0, "irq[3] low after W1C of every cause");
  queue_cleared(3);
endtask

// Register map: reset values, access types, unmapped addresses

typedef struct {
  int addr;
  logic [31:0] reset;
  logic [31:0] field;
  logic [31:0] kept;
  bit writable;
} reg_desc_t;

task check_register(input reg_desc_t desc, input string what);
  logic [31:0] value;
  logic [31:0] written;
  reg_read(desc.addr, value);
  check((value & desc.kept) == (desc.reset & desc.kept) && (value & ~desc.field) == 0, $sformatf(
        "%s at 0x%03h resets to %08h, expected %08h", what, desc.addr, value, desc.reset));
  written = $urandom();
  reg_write(desc.addr, written);
  reg_read(desc.addr, value);
  if (desc.writable) begin
    check((value & desc.kept) == (written & desc.kept) && (value & ~desc.field) == 0, $sformatf(
          "%s at 0x%03h: wrote %08h, reads %08h", what, desc.addr, written, value));
    reg_write(desc.addr, desc.reset);
  end else begin
    check((value & desc.kept) == (desc.reset & desc.kept), $sformatf(
          "read-only %s at 0x%03h changed to %08h", what, desc.addr, value));
  end
endtask

task test_regmap();
  reg_desc_t globals[$];
  reg_desc_t queue_regs[$];
  logic [31:0] value;
  logic [31:0] old_value;
  logic [1:0] resp;
  int p;
  int q[4];
  int unmapped[] = '{
      32'h044,
      32'h048,
      32'h080,
      32'h0FC,
      32'h144,
      32'h1FC,
      32'h2A0,
      32'h444,
      32'h500,
      32'h504,
      32'h1000,
      32'h8000,
      32'hFFFC
  };
  logic [31:0] caps = num_siso == 8 ? 32'h1380_3408 : 32'h1380_3402;
  bus_setup(20, 0, 0, 3);

  globals = '{
      '{RegId, BlockId, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 0},
      '{RegCaps, caps, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 0},
      '{RegCtrl, 32'h0, 32'h1, 32'h1, 1},
      '{RegStatus, 32'h1, 32'h3, 32'h3, 0},
      '{RegWdogLimit, 32'd2000, 32'hFFFF, 32'hFFFF, 1},
      '{RegSbBaseLo, 32'h0, 32'hFFFF_FFFF, 32'hFFFF_FFE0, 1},
      '{RegSbBaseHi, 32'h0, 32'hFFFF, 32'hFFFF, 1},
      '{RegSbStride, 32'h0, 32'hFFFF_FFFF, 32'hFFFF_FFE0, 1},
      '{RegTblIndex, 32'h0, 32'hFF, 32'hFF, 1},
      '{RegTblP, 32'h0, 32'h1FFF, 32'h1FFF, 1},
      '{RegTblQ01, 32'h0, 32'h1FFF_1FFF, 32'h1FFF_1FFF, 1},
      '{RegTblQ23, 32'h0, 32'h1FFF_1FFF, 32'h1FFF_1FFF, 1},
      '{RegWrDrain, 32'h0, 32'hF, 32'hF, 0}
  };
  queue_regs = '{
      '{QrDqBaseLo, 32'h0, 32'hFFFF_FFFF, 32'hFFFF_FFC0, 1},
      '{QrDqBaseHi, 32'h0, 32'hFFFF, 32'hFFFF, 1},
      '{QrDqSize, 32'h0, 32'h1FFF, 32'h1FFF, 1},
      '{QrDqHead, 32'h0, 32'hFFF, 32'hFFF, 0},
      '{QrCqBaseLo, 32'h0, 32'hFFFF_FFFF, 32'hFFFF_FFE0, 1},
      '{QrCqBaseHi, 32'h0, 32'hFFFF, 32'hFFFF, 1},
      '{QrCqSize, 32'h0, 32'h1FFF, 32'h1FFF, 1},
      '{QrCqProd, 32'h0, 32'hFFF, 32'hFFF, 0},
      '{QrPrio, 32'h100, 32'hFF01, 32'hFF01, 1},
      '{QrCoalCount, 32'h1, 32'hFFFF, 32'hFFFF, 1},
      '{QrCoalTimer, 32'h0, 32'hFF_FFFF, 32'hFF_FFFF, 1},
      '{QrIntMask, 32'hF, 32'hF, 32'hF, 1}
  };

  // Reset values and access types
  foreach (globals[i]) check_register(globals[i], "global register");
  for (int qq = 0; qq < NumQueues; qq++) begin
    foreach (queue_regs[i]) begin
      reg_desc_t desc = queue_regs[i];
      desc.addr = qreg(qq, 8'(desc.addr));
      check_register(desc, $sformatf("queue %0d register", qq));
    end
    read_check(qreg(qq, QrDqTail), 32'hFFFF_FFFF, 32'h0, "DQ_TAIL reset");
    read_check(qreg(qq, QrCqCons), 32'hFFFF_FFFF, 32'h0, "CQ_CONS reset");
    read_check(qreg(qq, QrCtrl), 32'hFFFF_FFFF, 32'h0, "queue CTRL reset");
    read_check(qreg(qq, QrStatus), 32'hFFFF_FFFF, 32'h0, "queue STATUS reset");
    read_check(qreg(qq, QrIntCause), 32'hFFFF_FFFF, 32'h0, "INT_CAUSE reset");
    check(vif.irq[qq] === 1'b0, "irq low after reset");
  end
  read_check(RegTblCommit, 32'hFFFF_FFFF, 32'h0, "TBL_COMMIT reset");

  // Tail and consumer writes need a value below the ring size
  reg_write(qreg(1, QrDqSize), 16);
  reg_write(qreg(1, QrCqSize), 16);
  reg_write(qreg(1, QrDqTail), 5);
  reg_write(qreg(1, QrCqCons), 7);
  read_check(qreg(1, QrDqTail), 32'hFFF, 5, "DQ_TAIL below the size");
  read_check(qreg(1, QrCqCons), 32'hFFF, 7, "CQ_CONS below the size");
  reg_write(qreg(1, QrDqTail), 16);
  reg_write(qreg(1, QrCqCons), 200);
  read_check(qreg(1, QrDqTail), 32'hFFF, 5, "DQ_TAIL write at the size ignored");
  read_check(qreg(1, QrCqCons), 32'hFFF, 7, "CQ_CONS write past the size ignored");

  // Ring settings are frozen while the queue is enabled (the block stays disabled)
  reg_write(qreg(1, QrCtrl), 1);
  reg_write(qreg(1, QrDqBaseLo), 32'h1234_5600);
  reg_write(qreg(1, QrCqSize), 9);
  read_check(qreg(1, QrDqBaseLo), 32'hFFFF_FFC0, 32'h0, "DQ_BASE_LO frozen while enabled");
  read_check(qreg(1, QrCqSize), 32'h1FFF, 16, "CQ_SIZE frozen while enabled");
  read_check(qreg(1, QrCtrl), 32'h3, 32'h1, "queue ENABLE reads back");
  reg_write(qreg(1, QrCtrl), 0);
  reg_write(qreg(1, QrDqBaseLo), 32'h1234_5600);
  read_check(qreg(1, QrDqBaseLo), 32'hFFFF_FFC0, 32'h1234_5600,
             "DQ_BASE_LO written while disabled");

  // Byte strobes
  reg_write(RegWdogLimit, 32'h0000_ABCD, 4'b0001);
  read_check(RegWdogLimit, 32'hFFFF, 32'h07CD, "byte write of WDOG_LIMIT");
  reg_write(RegWdogLimit, 32'h0000_1200, 4'b0010);
  read_check(RegWdogLimit, 32'hFFFF, 32'h12CD, "second byte of WDOG_LIMIT");
  reg_write(RegWdogLimit, 32'd2000);

  // Unmapped addresses answer SLVERR with zero data
  foreach (unmapped[i]) begin
    lite.read32(16'(unmapped[i]), value, resp);
    check(resp == AxiRespSlvErr && value == 0, $sformatf(
          "read of unmapped 0x%04h: resp %0d data %08h", unmapped[i], resp, value));
    lite.write32(16'(unmapped[i]), 32'hFFFF_FFFF, resp);
    check(resp == AxiRespSlvErr, $sformatf("write of unmapped 0x%04h: resp %0d", unmapped[i], resp
          ));
  end
  read_check(RegCtrl, 32'hFFFF_FFFF, 32'h0, "CTRL untouched by unmapped writes");

  // Default table read-back
  for (int index = 3; index < TableEntries; index += 31) begin
    void'(wk_top_tbl_default(index, p, q[0], q[1], q[2], q[3]));
    reg_write(RegTblIndex, index);
    read_check(RegTblRdP, 32'h3_1FFF, 32'h3_0000 | p, $sformatf("default entry %0d P", index));
    read_check(RegTblRdQ01, 32'h1FFF_1FFF, q[0] | (q[1] << 16), $sformatf(
               "default entry %0d Q01", index));
    read_check(RegTblRdQ23, 32'h1FFF_1FFF, q[2] | (q[3] << 16), $sformatf(
               "default entry %0d Q23", index));
  end

  // A read and a write of one register issued in the same cycle
  lite.delay_max = 0;
  reg_read(RegSbStride, old_value);
  repeat (3) @(posedge vif.clk);
  fork
    lite.read32(RegSbStride, value, resp);
    reg_write(RegSbStride, old_value ^ 32'h5555_5540);
  join
  if (lite.ar_cycle == lite.aw_cycle) begin
    check(value == old_value, $sformatf(
          "read meeting a write returns %08h, expected the old %08h", value, old_value));
  end else begin
    note($sformatf(
         "read accepted at %0d and write at %0d, not in one cycle", lite.ar_cycle, lite.aw_cycle));
    check(value == old_value || value == (old_value ^ 32'h5555_5540), "read during a write");
  end
  read_check(RegSbStride, 32'hFFFF_FFE0, old_value ^ 32'h5555_5540, "write after the meeting");
endtask

// A full completion ring stalls its own queue alone

task test_ring_full();
  logic [31:0] value;
  bus_setup(20, 10, 5, 2);
  block_enable();
  queue_setup(0, 2);
  reg_write(qreg(0, QrCtrl), 0);
  reg_write(qreg(0, QrDqSize), 8);
  reg_write(qreg(0, QrCtrl), 1);
  dq_size[0] = 8;
  queue_setup(1, 8);
  queue_polled[0] = 1'b0;
  service_on = 1'b1;
  for (int n = 0; n < 3; n++) begin
    post(decode_job(0, 256, 512, n, 2, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), n));
  end
  for (int n = 0; n < 5; n++) begin
    post(decode_job(1, 320, 640, n % 4, 2, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), n));
  end
  wait_done(100_000);
  repeat (3000) @(posedge vif.clk);
  read_check(qreg(0, QrCqProd), 32'hFFF, 32'h1, "queue 0 stops after one record in a ring of two");
  check(records_written_since(0, 0) == 1, $sformatf(
        "queue 0 wrote %0d records into a full ring", records_written_since(0, 0)));
  reg_read(qreg(0, QrStatus), value);
  check(value[15:8] != 0, $sformatf("queue 0 keeps its jobs while the ring is full (%08h)", value));
  queue_polled[0] = 1'b1;
  wait_done(100_000);
endtask

// Rings of two and three entries, so jobs in flight outnumber the ring entries

task test_small_ring();
  int sizes[8] = '{6144, 1088, 256, 256, 6144, 256, 1088, 256};
  int posters = 2;
  bus_setup(20, 0, 0, 1);
  block_enable();
  queue_setup(0, 3);
  queue_setup(1, 2);
  service_on = 1'b1;
  for (int q = 0; q < 2; q++) begin
    fork
      automatic int qq = q;
      begin
        for (int n = 0; n < 8; n++) begin
          int k = sizes[(n+qq)%8];
          post(decode_job(qq, k, 2 * k, 0, 4, 1'b0, ChanAwgn, snr_for(k, 2 * k, 2.0), n));
        end
        posters--;
      end
    join_none
  end
  while (posters != 0) @(posedge vif.clk);
  wait_done(300_000);
endtask

// Strict and weighted fetch order, and ENABLE cleared with jobs in flight

task test_arbitration();
  int order[$];
  int weight[NumQueues] = '{2, 1, 0, 1};
  int left[NumQueues];
  int run_queue = -1;
  int run_length = 0;
  longint unsigned start;
  longint unsigned seen;
  logic [31:0] head;
  bus_setup(20, 0, 0, 1);
  block_enable();
  reg_write(RegCtrl, 0);
  queue_setup(0, 16, 32'h0200);
  queue_setup(1, 16, 32'h0100);
  queue_setup(2, 16, 32'h0101);
  queue_setup(3, 16, 32'h0000);
  service_on = 1'b1;
  for (int n = 0; n < 3; n++) begin
    for (int q = 0; q < NumQueues; q++) begin
      post(decode_job(q, 256, 512, 0, 2, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 4 * n + q));
    end
  end
  start = cycle;
  reg_write(RegCtrl, 1);
  wait_done(100_000);

  // Queue 2 is strict, the others share by weight (0 counts as 1)
  fetch_order(start, order);
  check(order.size() == 12, $sformatf("%0d descriptor fetches, expected 12", order.size()));
  for (int i = 0; i < 3 && i < order.size(); i++) begin
    check(order[i] == 2, $sformatf("fetch %0d from queue %0d before the strict queue", i, order[i]
          ));
  end
  left = '{3, 3, 0, 3};
  for (int i = 3; i < order.size(); i++) begin
    int q = order[i];
    int others = 0;
    for (int r = 0; r < NumQueues; r++) if (r != q) others += left[r];
    run_length = q == run_queue ? run_length + 1 : 1;
    run_queue  = q;
    if (others != 0) begin
      check(run_length <= (weight[q] == 0 ? 1 : weight[q]), $sformatf(
            "fetch %0d: %0d fetches in a row from queue %0d with weight %0d",
            i,
            run_length,
            q,
            weight[q]
            ));
    end
    left[q]--;
  end
  note($sformatf("fetch order %p", order));

  // ENABLE cleared with jobs in flight: no new fetch, the fetched jobs complete
  for (int n = 0; n < 6; n++) begin
    post(decode_job(1, 1088, 3 * 1088 + 12, 0, 4, 1'b0, ChanAwgn, snr_for(1088, 3276, 2.0), n));
  end
  wait_bits(qreg(1, QrDqHead), 32'hFFF, 32'((dq_tail[1] + dq_size[1] - 4) % dq_size[1]), 20_000,
            "queue 1 fetched two of six", seen);
  reg_write(qreg(1, QrCtrl), 0);
  start = cycle;
  // A descriptor read already started at the write still lands; give it time
  repeat (2_000) @(posedge vif.clk);
  reg_read(qreg(1, QrDqHead), head);
  repeat (12_000) @(posedge vif.clk);
  read_check(qreg(1, QrDqHead), 32'hFFF, head, "no fetch after ENABLE is cleared");
  read_check(qreg(1, QrStatus), 32'hFF01, 32'h0, "queue 1 inactive and empty");
  check(pending[1].size() == (dq_tail[1] + dq_size[1] - int'(head[11:0])) % dq_size[1], $sformatf(
        "%0d jobs of queue 1 without a record with head %0d and tail %0d",
        pending[1].size(),
        head[11:0],
        dq_tail[1]
        ));
  reg_write(qreg(1, QrCtrl), 1);
  wait_done(100_000);
endtask

// Throughput of back-to-back decodes

task test_perf(input int k, input int count, input real target, input bit code = 1'b0,
               input bit log_map = 1'b0);
  wk_top_job jobs[$];
  longint unsigned first;
  longint unsigned last;
  real rate;
  string label = {log_map ? "log-MAP " : "", code_label(code)};
  int e = ncb(k, code);
  bus_setup(80, 0, 0, 0);
  poll_gap = 64;
  block_enable();
  queue_setup(0, 32);
  service_on = 1'b1;
  for (int n = 0; n < count; n++) begin
    wk_top_job job = decode_job(
        0, k, e, 0, 6, 1'b0, ChanAwgn, snr_for(k, e, 1.0), n % 32, code, int'(log_map)
    );
    jobs.push_back(job);
  end
  foreach (jobs[i]) post(jobs[i]);
  wait_done(longint'(count) * longint'(k) * 4 + 100_000);
  first = record_cycle(0, jobs[1].index);
  last  = record_cycle(0, jobs[count-1].index);
  check(first != 0 && last > first, "records of the throughput run seen");
  if (last > first) begin
    rate = real'(k) * real'(count - 2) / real'(last - first);
    $display("perf %sK=%0d: %0.3f decoded bits per clock over %0d jobs (target %0.2f)", label, k,
             rate, count - 2, target);
    check(rate >= target, $sformatf("%sK=%0d throughput %0.3f below %0.2f", label, k, rate, target
          ));
  end
endtask

// Resets of a single cycle, at power-up from random state and in traffic

task run_test_reset(input string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_one_cycle": test_reset_one_cycle();
    default: found = 1'b0;
  endcase
endtask

// Power-up reset of a test, in rising edges with rst_n low. Every test but the one-cycle reset
// tests keeps five, and +reset_edges=N sets it for any test.
function void power_up(string name);
  reset_edges = name == "reset_one_cycle" ? 1 : 5;
  void'($value$plusargs("reset_edges=%d", reset_edges));
  release_access = name == "reset_one_cycle";
endfunction

// Register access in the first cycle after a reset
localparam logic [31:0] ReleaseWdogLimit = 32'd3000;

bit release_done;
longint unsigned release_edge;
longint unsigned release_ar_cycle;
longint unsigned release_aw_cycle;
logic [31:0] release_id;
logic [1:0] release_read_resp;
logic [1:0] release_write_resp;

// Called in the time step of the last edge with rst_n low. The read of ID and the write of
// WDOG_LIMIT are driven at once and wait for ready, which the block raises in the first cycle
// after rst_n is sampled high, so both must be taken at the second edge from here.
task release_access_start();
  release_done = 1'b0;
  release_edge = vif.edges;
  lite.delay_max = 0;
  fork
    begin
      lite.read32(RegId, release_id, release_read_resp);
      release_ar_cycle = lite.ar_cycle;
    end
    begin
      lite.write32(RegWdogLimit, ReleaseWdogLimit, release_write_resp);
      release_aw_cycle = lite.aw_cycle;
    end
  join
  release_done = 1'b1;
endtask

task release_access_check(input string what);
  wait (release_done);
  check(release_read_resp == AxiRespOkay && release_id == BlockId, $sformatf(
        "%s: ID read right after the reset returns %08h, response %0d", what, release_id,
        release_read_resp));
  check(release_write_resp == AxiRespOkay, $sformatf(
        "%s: WDOG_LIMIT write right after the reset gets response %0d", what, release_write_resp));
  check(release_ar_cycle == release_edge + 2 && release_aw_cycle == release_edge + 2, $sformatf(
        "%s: read taken %0d and write %0d edges after the reset edge, expected 2", what,
        release_ar_cycle - release_edge, release_aw_cycle - release_edge));
  read_check(RegWdogLimit, 32'hFFFF, ReleaseWdogLimit,
             {what, ": WDOG_LIMIT written right after the reset"});
  read_check(RegWrDrain, 32'hF, 32'h0, {what, ": WR_DRAIN after the reset"});
endtask

task reset_setup();
  bus_setup(30, 10, 10, 2);
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;
endtask

// Global reset with rst_n low for exactly one rising edge, then the register access and a new
// set-up. The memory model drops every transfer in flight with the block.
task one_cycle_reset(input string what);
  service_stop();
  for (int q = 0; q < NumQueues; q++) begin
    queue_cleared(q);
    queue_polled[q] = 1'b0;
  end
  note($sformatf("%s: rst_n low for one edge", what));
  vif.rst_n <= 1'b0;
  @(posedge vif.clk);
  vif.rst_n <= 1'b1;
  release_access_start();
  lite.delay_max = 2;
  release_access_check(what);
  tbl_reset();
  b_events.delete();
  for (int q = 0; q < NumQueues; q++) consumed[q] = 0;
  reset_setup();
endtask

// A decode, a combining HARQ decode with write-back, or an encode, of either code. Half of the
// decodes export their soft output and half run in log-MAP mode.
function wk_top_job reset_job(int q, int kind, int k);
  bit code = $urandom_range(1) && !db_refused(k);
  int e = e_for_rate(k, $urandom_range(4), code);
  int mode = $urandom_range(1);
  bit export_soft = $urandom_range(1);
  wk_top_job job;
  case (kind)
    0: begin
      if (export_soft) se_arm();
      job = decode_job(q, k, e, $urandom_range(3), $urandom_range(1, 6), 1'($urandom()), ChanAwgn,
                       snr_for(k, e, real'($urandom_range(30)) / 10.0), $urandom_range(63), code,
                       mode);
    end
    1: begin
      wk_top_packet pkt = new_packet(k, -1, code);
      preset_record(pkt, RecValid, snr_for(k, ncb(k, code), -2.0));
      if (export_soft) begin
        job = export_harq(q, pkt, $urandom_range(3), e, $urandom_range(1, 4), 1'b1, 1'b1, 1'b1,
                          snr_for(k, e, -1.0 + real'($urandom_range(30)) / 10.0), ChanAwgn, -1,
                          $urandom_range(63), mode);
      end else begin
        job = harq_job(q, pkt, $urandom_range(3), e, $urandom_range(1, 4), 1'b1, 1'b1, 1'b1,
                       snr_for(k, e, -1.0 + real'($urandom_range(30)) / 10.0), ChanAwgn, -1,
                       $urandom_range(63), mode);
      end
    end
    default: begin
      job = encode_job(q, k, e, $urandom_range(3), $urandom_range(31), $urandom_range(31), code);
    end
  endcase
  return job;
endfunction

// One job of each kind on every queue, in an order drawn per queue, with K up to kmax
task reset_traffic(input int kmax);
  for (int q = 0; q < NumQueues; q++) begin
    int first = $urandom_range(2);
    for (int n = 0; n < 3; n++) begin
      int k = KStep * $urandom_range(KMin / KStep, kmax / KStep);
      post(reset_job(q, (first + n) % 3, k));
    end
  end
endtask

task test_reset_one_cycle();
  release_access_check("power-up reset");
  reset_setup();
  reset_traffic(1024);
  wait_done(1_000_000);

  // Resets at a drawn cycle of the larger jobs, each followed by new traffic
  for (int n = 1; n <= 3; n++) begin
    int wait_cycles = $urandom_range(200, 4000);
    reset_traffic(6144);
    repeat (wait_cycles) @(posedge vif.clk);
    check(jobs_pending() != 0, $sformatf("jobs still in flight at reset %0d", n));
    one_cycle_reset($sformatf("reset %0d, %0d cycles into its traffic", n, wait_cycles));
    reset_traffic(1024);
    wait_done(1_000_000);
  end
endtask

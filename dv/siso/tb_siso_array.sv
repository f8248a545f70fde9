// Unit testbench of the SISO array, bit-exact against the reference model
module tb_siso_array;
  import wk_pkg::*;
  import wk_model_dpi_pkg::*;

  parameter int NumSiso = 8;

  localparam int PairWidth = $clog2(KMax / NumSiso / 2);
  localparam int CycleLimit = 4_000_000;
  localparam int DbFill = 56;
  localparam int MaxReports = 10;

  // Model output fields of the soft-output export
  localparam int OutExportSys = 3;
  localparam int OutExportPar = 4;

  // Channels of the stimulus generator
  localparam int ChanRandom = 0;
  localparam int ChanZero = 1;
  localparam int ChanStrong = 2;
  localparam int ChanAwgn = 3;

  // AWGN channel: Es/N0 in dB and LLR scale
  localparam real AwgnEsN0 = -3.0;
  localparam real AwgnScale = 4.0;

  typedef struct {
    int k;
    int channel;
    int seed;
    int iterations;
    int stall_percent;
  } case_t;

  typedef struct packed {
    logic valid;
    logic [PairWidth-1:0] pair;
  } read_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  wk_siso_ctl_if ctl ();
  wk_siso_mem_if #(.NumSiso(NumSiso)) smem ();

  wk_siso_array #(
      .NumSiso(NumSiso)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.siso),
      .smem (smem.siso)
  );

  // Current decode
  chandle dec = null;
  byte cb[NcbMax];
  byte burst[NcbMax];
  byte unsigned cbits[NcbMax];
  byte unsigned payload[KMax/8];
  int seg_len = 0;
  int stall_percent = 0;
  int current_k = 0;
  code_e current_code = CodeBinary;
  bit current_log_map = 1'b0;
  bit current_export = 1'b0;
  int current_seed = 0;
  int current_h = 0;
  bit checking = 1'b0;
  int passed = 0;
  int failed = 0;
  int unsigned mismatches = 0;
  int unsigned writes_seen = 0;
  int unsigned saturated_ext = 0;
  int unsigned saturated_apr = 0;
  int unsigned clipped_apr = 0;
  int unsigned saturated_llr = 0;
  int unsigned exports_seen = 0;
  int unsigned export_high = 0;
  int unsigned export_low = 0;
  int last_worst = 0;

  // Memory side: read data SisoRdLatency non-stalled cycles after the request
  read_t read_pipe[SisoRdLatency];
  logic [NumSiso-1:0][1:0][LlrWidth-1:0] resp_sys;
  logic [NumSiso-1:0][1:0][LlrWidth-1:0] resp_par;
  logic [NumSiso-1:0][1:0][ExtWidth-1:0] resp_apr;
  logic [NumSiso-1:0][ExtWidth-1:0] resp_apr11;
  logic [NumSiso-1:0][1:0] resp_oth;
  logic [NumSiso-1:0][1:0][LlrWidth-1:0] junk_llr;
  logic [NumSiso-1:0][1:0][ExtWidth-1:0] junk_apr;
  logic [NumSiso-1:0][ExtWidth-1:0] junk_apr11;
  logic [NumSiso-1:0][1:0] junk_oth;
  logic junk_valid;
  logic stall_q = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int n = 0; n < SisoRdLatency; n++) read_pipe[n] <= '0;
      stall_q <= 1'b0;
    end else begin
      if (!stall_q) begin
        read_pipe[0] <= '{valid: smem.rd_valid, pair: smem.rd_pair};
        for (int n = 1; n < SisoRdLatency; n++) read_pipe[n] <= read_pipe[n-1];
        if (read_pipe[SisoRdLatency-2].valid) begin
          for (int lane = 0; lane < NumSiso; lane++) begin
            int step;
            for (int e = 0; e < 2; e++) begin
              int t;
              t = lane * seg_len + 2 * int'(read_pipe[SisoRdLatency-2].pair) + e;
              resp_sys[lane][e] <= LlrWidth'(wk_dpi_dec_in(dec, InSys, t));
              resp_par[lane][e] <= LlrWidth'(wk_dpi_dec_in(dec, InPar, t));
              resp_apr[lane][e] <= ExtWidth'(wk_dpi_dec_in(dec, InApr, t));
              if (wk_dpi_dec_in(dec, InApr, t) inside {-ExtMax, ExtMax}) saturated_apr++;
              if (current_code == CodeDoubleBinary && apr_clipped(wk_dpi_dec_in(dec, InApr, t)))
                clipped_apr++;
              resp_oth[lane][e] <= 1'(wk_dpi_dec_in(dec, InOth, t));
              if (wk_dpi_dec_in(dec, InSys, t) inside {-LlrMax, LlrMax}
                  || wk_dpi_dec_in(dec, InPar, t) inside {-LlrMax, LlrMax})
                saturated_llr++;
            end
            // The value of 11 of couple j = t/2
            step = (lane * seg_len) / 2 + int'(read_pipe[SisoRdLatency-2].pair);
            if (current_code == CodeDoubleBinary) begin
              resp_apr11[lane] <= ExtWidth'(wk_dpi_dec_in(dec, InApr11, step));
              if (wk_dpi_dec_in(dec, InApr11, step) inside {-ExtMax, ExtMax}) saturated_apr++;
              if (apr_clipped(wk_dpi_dec_in(dec, InApr11, step))) clipped_apr++;
            end
          end
        end
      end
      stall_q <= ($urandom_range(99) < stall_percent);
    end
    for (int lane = 0; lane < NumSiso; lane++) begin
      for (int e = 0; e < 2; e++) begin
        junk_llr[lane][e] <= LlrWidth'($urandom);
        junk_apr[lane][e] <= ExtWidth'($urandom);
        junk_oth[lane][e] <= 1'($urandom);
      end
    end
    junk_valid <= 1'($urandom);
  end

  // Inputs carry junk while stalled, which the array must ignore
  assign smem.stall = stall_q;
  assign smem.rd_data_valid = stall_q ? junk_valid : read_pipe[SisoRdLatency-1].valid;
  assign smem.rd_sys = stall_q ? junk_llr : resp_sys;
  assign smem.rd_par = stall_q ? junk_llr : resp_par;
  assign smem.rd_apr = stall_q ? junk_apr : resp_apr;
  // The value of 11 takes junk of its own only from existing draws, so that the binary runs
  // keep their random sequences
  for (genvar lane = 0; lane < NumSiso; lane++) begin : g_junk11
    assign junk_apr11[lane] = junk_apr[lane][0] ^ {junk_apr[lane][1][3:0], junk_apr[lane][1][7:4]};
  end

  assign smem.rd_apr11 = (stall_q || current_code == CodeBinary) ? junk_apr11 : resp_apr11;
  assign smem.rd_oth   = stall_q ? junk_oth : resp_oth;

  // Every write against the model
  always @(posedge clk) begin
    if (rst_n && checking && smem.wr_valid && !smem.stall) begin
      writes_seen <= writes_seen + 1;
      for (int lane = 0; lane < NumSiso; lane++) begin
        for (int e = 0; e < 2; e++) begin
          int t;
          int exp_ext;
          int exp_dec;
          int exp_oth;
          int got_ext;
          t = lane * seg_len + 2 * int'(smem.wr_pair) + e;
          exp_ext = wk_dpi_dec_out(dec, OutExt, t);
          exp_dec = wk_dpi_dec_out(dec, OutDec, t);
          exp_oth = wk_dpi_dec_in(dec, InOth, t);
          got_ext = int'(signed'(smem.wr_ext[lane][e]));
          if (exp_ext inside {-ExtMax, ExtMax}) saturated_ext++;
          if (got_ext != exp_ext || int'(smem.wr_dec[lane][e]) != exp_dec
              || int'(smem.wr_oth[lane][e]) != exp_oth) begin
            if (mismatches < MaxReports) begin
              $display("MISMATCH K=%0d seed=%0d h=%0d step=%0d lane=%0d: %s, expected %s",
                       current_k, current_seed, current_h, t, lane,
                       $sformatf("ext %0d dec %0d oth %0d", got_ext, smem.wr_dec[lane][e],
                                 smem.wr_oth[lane][e]), $sformatf("ext %0d dec %0d oth %0d",
                                                                  exp_ext, exp_dec, exp_oth));
            end
            mismatches++;
          end
        end
        if (current_code == CodeDoubleBinary) begin
          int step;
          int exp_ext11;
          int got_ext11;
          step = (lane * seg_len) / 2 + int'(smem.wr_pair);
          exp_ext11 = wk_dpi_dec_out(dec, OutExt11, step);
          got_ext11 = int'(signed'(smem.wr_ext11[lane]));
          if (exp_ext11 inside {-ExtMax, ExtMax}) saturated_ext++;
          if (got_ext11 != exp_ext11) begin
            if (mismatches < MaxReports) begin
              $display("MISMATCH K=%0d seed=%0d h=%0d couple=%0d lane=%0d: value of 11 %0d, %s",
                       current_k, current_seed, current_h, step, lane, got_ext11,
                       $sformatf("expected %0d", exp_ext11));
            end
            mismatches++;
          end
        end else if (smem.wr_ext11[lane] != '0) begin
          if (mismatches < MaxReports) begin
            $display("MISMATCH K=%0d seed=%0d h=%0d pair=%0d lane=%0d: binary value of 11 %0d",
                     current_k, current_seed, current_h, smem.wr_pair, lane,
                     signed'(smem.wr_ext11[lane]));
          end
          mismatches++;
        end
      end
    end
  end

  // Every export write against the model. An export job writes with every extrinsic write,
  // and a job without export never writes one.
  always @(posedge clk) begin
    if (rst_n && checking && !smem.stall && (smem.wr_valid || smem.exp_valid)) begin
      if (smem.exp_valid != (smem.wr_valid && current_export)) begin
        if (mismatches < MaxReports) begin
          $display("MISMATCH K=%0d seed=%0d h=%0d: exp_valid %0d with wr_valid %0d, export %0d",
                   current_k, current_seed, current_h, smem.exp_valid, smem.wr_valid,
                   current_export);
        end
        mismatches++;
      end else if (smem.exp_valid) begin
        exports_seen <= exports_seen + 1;
        if (smem.exp_pair != smem.wr_pair || smem.exp_parity2 != 1'(current_h % 2)) begin
          if (mismatches < MaxReports) begin
            $display("MISMATCH K=%0d seed=%0d h=%0d: export pair %0d parity2 %0d, write pair %0d",
                     current_k, current_seed, current_h, smem.exp_pair, smem.exp_parity2,
                     smem.wr_pair);
          end
          mismatches++;
        end
        for (int lane = 0; lane < NumSiso; lane++) begin
          for (int e = 0; e < 2; e++) begin
            int t;
            int exp_sys;
            int exp_par;
            int got_sys;
            int got_par;
            bit natural;
            t = lane * seg_len + 2 * int'(smem.exp_pair) + e;
            natural = (current_h % 2 == 0);
            exp_sys = wk_dpi_dec_out(dec, OutExportSys, t);
            exp_par = wk_dpi_dec_out(dec, OutExportPar, t);
            got_sys = int'(signed'(smem.exp_sys[lane][e]));
            got_par = int'(signed'(smem.exp_par[lane][e]));
            if (exp_par == LlrMax || (natural && exp_sys == LlrMax)) export_high++;
            if (exp_par == -LlrMax || (natural && exp_sys == -LlrMax)) export_low++;
            if (got_par != exp_par || (natural && got_sys != exp_sys)) begin
              if (mismatches < MaxReports) begin
                $display("MISMATCH K=%0d seed=%0d h=%0d step=%0d lane=%0d: %s, expected %s",
                         current_k, current_seed, current_h, t, lane,
                         $sformatf("export sys %0d par %0d", got_sys, got_par),
                         $sformatf("sys %0d par %0d", exp_sys, exp_par));
              end
              mismatches++;
            end
          end
        end
      end
    end
  end

  // A stored value whose scaled a-priori value the double-binary clip of the mode limits
  function automatic bit apr_clipped(int stored);
    int magnitude;
    magnitude = stored < 0 ? -stored : stored;
    return (3 * magnitude + 2) / 4 > (current_log_map ? DbAprClipLogMap : DbAprClip);
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      $display("ERROR watchdog: no end after %0d cycles", CycleLimit);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_siso_array: watchdog");
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Job start: tail betas of both component codes of a binary job. A double-binary job
  // leaves the tail metric unit idle.
  task automatic start_job(output int errors);
    int limit;
    logic [NumTail-1:0][LlrWidth-1:0] tail;
    errors = 0;
    @(posedge clk);
    if (current_code == CodeDoubleBinary) begin
      tail = '0;
      for (int m = 0; m < NumTail; m++) tail[m] = LlrWidth'($urandom);
    end else begin
      for (int m = 0; m < NumTail; m++) begin
        tail[m] = LlrWidth'(wk_dpi_stream_llr(current_k, cb, 3, m));
      end
    end
    smem.tail_llr <= tail;
    ctl.code <= current_code;
    ctl.log_map <= current_log_map;
    ctl.export_soft <= current_export;
    ctl.job_start <= 1'b1;
    @(posedge clk);
    ctl.job_start <= 1'b0;
    if (current_code == CodeDoubleBinary) begin
      for (int n = 0; n < 4; n++) begin
        @(posedge clk);
        if (ctl.busy || u_dut.tail_busy) begin
          $display("ERROR K=%0d: tail metric unit started for a double-binary job", current_k);
          errors++;
          break;
        end
      end
      return;
    end
    limit = 1000;
    do begin
      @(posedge clk);
      limit--;
    end while (ctl.busy && limit > 0);
    if (limit == 0) begin
      $display("ERROR K=%0d: tail metrics never finished", current_k);
      errors++;
    end
    for (int code = 0; code < 2; code++) begin
      for (int state = 0; state < 8; state++) begin
        int got;
        int expected;
        got = int'(u_dut.tail_beta[code][state]);
        expected = wk_dpi_dec_tail_beta(dec, code, state);
        if (got != expected) begin
          $display("MISMATCH K=%0d seed=%0d tail beta code %0d state %0d: %0d, expected %0d",
                   current_k, current_seed, code + 1, state, got, expected);
          errors++;
        end
      end
    end
  endtask

  // One half-iteration; returns cycles from hi_start to hi_done, all and non-stalled
  task automatic run_half(int h, int abort_after, output int cycles, output int active_cycles,
                          output int errors);
    int limit;
    int pairs;
    errors = 0;
    pairs = seg_len / 2;
    current_h = h;
    writes_seen = 0;
    exports_seen = 0;
    @(posedge clk);
    ctl.hi_interleaved <= h[0];
    ctl.hi_iter <= 4'(h / 2);
    ctl.seg_len <= SegLenWidth'(seg_len);
    ctl.hi_start <= 1'b1;
    @(posedge clk);
    ctl.hi_start <= 1'b0;
    cycles = 1;
    active_cycles = stall_q ? 0 : 1;
    limit = 8 * (pairs + 64) + 1000;
    while (!ctl.hi_done && cycles < limit) begin
      if (abort_after > 0 && cycles == abort_after) begin
        ctl.abort <= 1'b1;
        @(posedge clk);
        ctl.abort <= 1'b0;
        @(posedge clk);
        if (ctl.busy || smem.rd_valid || smem.wr_valid) begin
          $display("ERROR K=%0d h=%0d: array still busy after abort", current_k, h);
          errors++;
        end
        return;
      end
      @(posedge clk);
      cycles++;
      if (!stall_q) active_cycles++;
    end
    if (!ctl.hi_done) begin
      $display("ERROR K=%0d h=%0d: no hi_done within %0d cycles", current_k, h, limit);
      errors++;
    end
    if (writes_seen != pairs) begin
      $display("ERROR K=%0d h=%0d: %0d writes checked, expected %0d", current_k, h, writes_seen,
               pairs);
      errors++;
    end
    if (exports_seen != (current_export ? pairs : 0)) begin
      $display("ERROR K=%0d h=%0d: %0d export writes checked, expected %0d", current_k, h,
               exports_seen, current_export ? pairs : 0);
      errors++;
    end
  endtask

  // Channel LLRs of a case, then the model's decoder over them
  task automatic open_decode(case_t c);
    int ncb;
    int p;
    int q[4];
    int rc;
    bit db;
    db  = (current_code == CodeDoubleBinary);
    ncb = db ? 3 * c.k : 3 * c.k + 12;
    process::self().srandom(c.seed);
    if (db) rc = wk_dpi_db_tbl_default(c.k / 64 - 1, p, q[0], q[1], q[2], q[3]);
    else rc = wk_dpi_tbl_default(c.k / 64 - 1, p, q[0], q[1], q[2], q[3]);
    if (rc != 0) begin
      dec = null;
      return;
    end
    if (c.channel == ChanStrong || c.channel == ChanAwgn) begin
      for (int n = 0; n < (c.k - 24) / 8; n++) payload[n] = 8'($urandom);
      if (db)
        wk_dpi_encode_code(int'(current_code), c.k, p, q[0], q[1], q[2], q[3], payload, cbits);
      else wk_dpi_encode(c.k, p, q[0], q[1], q[2], q[3], payload, cbits);
    end
    case (c.channel)
      ChanZero: begin
        for (int n = 0; n < ncb; n++) cb[n] = 0;
      end
      ChanStrong: begin
        // Full confidence with one position in 64 flipped and one erased
        for (int n = 0; n < ncb; n++) begin
          int r;
          r = $urandom_range(63);
          cb[n] = cbits[n] ? -8'sd31 : 8'sd31;
          if (r == 0) cb[n] = -cb[n];
          if (r == 1) cb[n] = 0;
        end
      end
      ChanAwgn: begin
        wk_dpi_awgn(64'(c.seed), AwgnEsN0, AwgnScale, ncb, cbits, burst);
        if (db) wk_dpi_derate_code(int'(current_code), c.k, 0, ncb, burst, burst, 0, cb);
        else wk_dpi_derate(c.k, 0, ncb, burst, burst, 0, cb);
      end
      default: begin
        // Uniform in [-31, 31] with one position in eight saturated
        for (int n = 0; n < ncb; n++) begin
          cb[n] = 8'($urandom_range(62)) - 8'sd31;
          if ($urandom_range(7) == 0) cb[n] = $urandom_range(1) ? 8'sd31 : -8'sd31;
        end
      end
    endcase
    if (current_log_map) begin
      dec = wk_dpi_dec_open_mode(int'(current_code), 1, c.k, NumSiso, p, q[0], q[1], q[2], q[3],
                                 MaxIterations, 0, cb);
    end else if (db) begin
      dec = wk_dpi_dec_open_code(int'(current_code), c.k, NumSiso, p, q[0], q[1], q[2], q[3],
                                 MaxIterations, 0, cb);
    end else begin
      dec = wk_dpi_dec_open(c.k, NumSiso, p, q[0], q[1], q[2], q[3], MaxIterations, 0, cb);
    end
  endtask

  // A job with abort_half at zero or more is aborted inside that half-iteration and ends
  // there, so that the next job starts on what the abort left behind
  task automatic run_case(case_t c, code_e code, bit with_abort, bit log_map = 1'b0,
                          int abort_half = -1, bit export_soft = 1'b1);
    int errors;
    int cycles;
    int active_cycles;
    int budget;
    int worst;
    int case_errors;
    int failures_before;
    string channel_name;
    string abort_note;
    string budget_name;
    string code_note;
    string mode_note;
    string export_note;
    string timing;
    string counts;
    string spans;
    int model_span;

    case (c.channel)
      ChanZero: channel_name = "zero";
      ChanStrong: channel_name = "strong";
      ChanAwgn: channel_name = "awgn";
      default: channel_name = "random";
    endcase

    abort_note = with_abort ? " after abort" : "";
    if (abort_half >= 0) abort_note = {abort_note, $sformatf(", aborted in h=%0d", abort_half)};
    code_note = (code == CodeDoubleBinary) ? "double-binary " : "";
    mode_note = log_map ? "log-MAP " : "";
    current_k = c.k;
    current_code = code;
    current_log_map = log_map;
    current_seed = c.seed;
    seg_len = c.k / NumSiso;
    if (code == CodeDoubleBinary) begin
      budget = seg_len / 2 + DbFill;
      budget_name = NumSiso == 8 ? "K/16+56" : "L/2+56";
    end else begin
      budget = seg_len / 2 + 40;
      budget_name = NumSiso == 8 ? "K/16+40" : "L/2+40";
    end
    worst = 0;
    case_errors = 0;
    failures_before = u_dut.u_chk.failures;
    mismatches = 0;
    saturated_ext = 0;
    saturated_apr = 0;
    clipped_apr = 0;
    saturated_llr = 0;
    export_high = 0;
    export_low = 0;
    current_export = export_soft;
    stall_percent = c.stall_percent;

    open_decode(c);
    if (dec == null) begin
      $display("ERROR K=%0d: the model refused the decode", c.k);
      failed++;
      return;
    end

    start_job(errors);
    case_errors += errors;

    checking = 1'b1;
    for (int h = 0; h < 2 * c.iterations; h++) begin
      wk_dpi_dec_run_half(dec, h);
      if (with_abort && h == 0) begin
        run_half(h, seg_len / 3 + 5, cycles, active_cycles, errors);
        case_errors += errors;
        wait_cycles(3);
      end
      if (h == abort_half) begin
        run_half(h, seg_len / 3 + 5, cycles, active_cycles, errors);
        case_errors += errors;
        break;
      end
      run_half(h, 0, cycles, active_cycles, errors);
      case_errors += errors;
      if (active_cycles > worst) worst = active_cycles;
      if (active_cycles > budget) begin
        $display("ERROR K=%0d h=%0d: %0d cycles, budget %0d", c.k, h, active_cycles, budget);
        case_errors++;
      end
    end
    checking = 1'b0;
    wait_cycles(4);

    // The span checker follows the same compares as the model, which adds the tail steps of
    // the binary code. An aborted half-iteration stops before the model's last compares.
    model_span = wk_dpi_dec_max_span(dec);
    if ((code == CodeDoubleBinary && abort_half < 0) ? u_dut.u_chk.max_span != model_span
        : u_dut.u_chk.max_span > model_span) begin
      $display("ERROR K=%0d: largest compare span %0d, the model's %0d", c.k, u_dut.u_chk.max_span,
               model_span);
      case_errors++;
    end
    wk_dpi_dec_close(dec);
    dec = null;

    case_errors += mismatches + (u_dut.u_chk.failures - failures_before);
    if (code == CodeDoubleBinary && clipped_apr == 0 && c.channel == ChanStrong
        && c.iterations > 1 && abort_half < 0) begin
      $display("ERROR K=%0d: no a-priori value reached the clip", c.k);
      case_errors++;
    end
    if (log_map && saturated_ext == 0 && c.channel == ChanStrong && c.iterations > 1
        && abort_half < 0) begin
      $display("ERROR K=%0d: no extrinsic reached saturation", c.k);
      case_errors++;
    end
    if (log_map && saturated_llr == 0 && c.channel == ChanStrong) begin
      $display("ERROR K=%0d: no saturated channel LLR was read", c.k);
      case_errors++;
    end
    if (export_soft && c.channel == ChanStrong && abort_half < 0
        && (export_high == 0 || export_low == 0)) begin
      $display("ERROR K=%0d: the exports did not saturate both ways", c.k);
      case_errors++;
    end
    export_note = export_soft ? $sformatf(
        ", %0d exports at +%0d and %0d at -%0d", export_high, LlrMax, export_low, LlrMax)
        : ", no export";
    last_worst = worst;
    timing = $sformatf(
        "%0d cycles per half-iteration (fill %0d, budget %s = %0d)",
        worst,
        worst - seg_len / 2,
        budget_name,
        budget
    );
    counts = $sformatf(
        "%0d saturated LLR reads, %0d saturated extrinsics written, %0d read back, %0d clipped",
        saturated_llr,
        saturated_ext,
        saturated_apr,
        clipped_apr
    );
    spans = $sformatf("largest compare span %0d (model %0d)", u_dut.u_chk.max_span, model_span);
    $display(
        "%s %s%sK=%0d NumSiso=%0d %s seed=%0d stall=%0d%% %0d iterations%s: %s, %s%s, %s, %0d errors",
        case_errors == 0 ? "PASS" : "FAIL", mode_note, code_note, c.k, NumSiso, channel_name,
        c.seed, c.stall_percent, c.iterations, abort_note, timing, counts, export_note, spans,
        case_errors);
    if (case_errors == 0) passed++;
    else failed++;
  endtask

  // Extrinsics and decisions of every half-iteration of a case that the model's two modes
  // give differently
  task automatic model_mode_diffs(case_t c, code_e code, output int diffs, output int values);
    chandle mode_dec[2];
    bit refused;
    diffs = 0;
    values = 0;
    refused = 1'b0;
    current_k = c.k;
    current_code = code;
    seg_len = c.k / NumSiso;
    for (int m = 0; m < 2; m++) begin
      current_log_map = 1'(m);
      open_decode(c);
      mode_dec[m] = dec;
      if (dec == null) refused = 1'b1;
    end
    dec = null;
    if (refused) begin
      diffs = -1;
    end else begin
      for (int h = 0; h < 2 * c.iterations; h++) begin
        wk_dpi_dec_run_half(mode_dec[0], h);
        wk_dpi_dec_run_half(mode_dec[1], h);
        for (int t = 0; t < c.k; t++) begin
          if (wk_dpi_dec_out(mode_dec[0], OutExt, t) != wk_dpi_dec_out(mode_dec[1], OutExt, t))
            diffs++;
          if (wk_dpi_dec_out(mode_dec[0], OutDec, t) != wk_dpi_dec_out(mode_dec[1], OutDec, t))
            diffs++;
          values += 2;
        end
        if (code == CodeDoubleBinary) begin
          for (int step = 0; step < c.k / 2; step++) begin
            if (wk_dpi_dec_out(mode_dec[0], OutExt11, step)
                != wk_dpi_dec_out(mode_dec[1], OutExt11, step))
              diffs++;
            values++;
          end
        end
      end
    end
    for (int m = 0; m < 2; m++) begin
      if (mode_dec[m] != null) wk_dpi_dec_close(mode_dec[m]);
    end
  endtask

  // The same job in max-log, log-MAP and max-log mode on the same decoders without a reset.
  // The mode changes no clock count, so all three take the same cycles per half-iteration.
  // The last run has no export, which changes no clock count either.
  // The model must first decode the job differently in the two modes, or an array that kept
  // its old mode would pass.
  task automatic run_mode_change(case_t c, code_e code);
    int worst[3];
    int diffs;
    int values;
    string verdict;
    model_mode_diffs(c, code, diffs, values);
    $display("%s mode change %sK=%0d NumSiso=%0d seed=%0d: %0d of %0d %s",
             diffs > 0 ? "PASS" : "FAIL", code == CodeDoubleBinary ? "double-binary " : "",
             c.k, NumSiso, c.seed, diffs, values,
             "extrinsics and decisions differ between the modes in the model");
    if (diffs > 0) passed++;
    else failed++;
    for (int n = 0; n < 3; n++) begin
      run_case(c, code, 1'b0, n == 1, -1, n != 2);
      worst[n] = last_worst;
    end
    verdict = (worst[1] == worst[0] && worst[2] == worst[0]) ? "PASS" : "FAIL";
    $display("%s mode change %sK=%0d NumSiso=%0d seed=%0d: %0d, %0d and %0d cycles per %s",
             verdict, code == CodeDoubleBinary ? "double-binary " : "", c.k, NumSiso, c.seed,
             worst[0], worst[1], worst[2], "half-iteration in max-log, log-MAP and max-log mode");
    if (verdict == "PASS") passed++;
    else failed++;
  endtask

  // A log-MAP export job aborted inside half-iteration abort_half, then a max-log job of the
  // same code without export
  task automatic run_abort_then_max_log(case_t aborted, case_t next, code_e code, int abort_half);
    run_case(aborted, code, 1'b0, 1'b1, abort_half);
    run_case(next, code, 1'b0, 1'b0, -1, 1'b0);
  endtask

  case_t cases[$];
  case_t db_cases[$];
  case_t lm_cases[$];
  case_t lm_db_cases[$];

  initial begin
    ctl.job_start = 1'b0;
    ctl.code = CodeBinary;
    ctl.log_map = 1'b0;
    ctl.export_soft = 1'b0;
    ctl.hi_start = 1'b0;
    ctl.hi_interleaved = 1'b0;
    ctl.hi_iter = '0;
    ctl.seg_len = '0;
    ctl.abort = 1'b0;
    smem.tail_llr = '0;

    if (NumSiso == 8) begin
      cases.push_back('{k: 256, channel: ChanRandom, seed: 1, iterations: 4, stall_percent: 0
                      });
      cases.push_back('{k: 256, channel: ChanZero, seed: 2, iterations: 4, stall_percent: 15});
      cases.push_back('{k: 256, channel: ChanStrong, seed: 3, iterations: 6, stall_percent: 15
                      });
      cases.push_back('{k: 320, channel: ChanRandom, seed: 4, iterations: 4, stall_percent: 15
                      });
      cases.push_back('{k: 320, channel: ChanStrong, seed: 5, iterations: 6, stall_percent: 30
                      });
      cases.push_back('{k: 384, channel: ChanRandom, seed: 6, iterations: 4, stall_percent: 15
                      });
      cases.push_back('{k: 448, channel: ChanAwgn, seed: 7, iterations: 4, stall_percent: 15});
      cases.push_back('{k: 512, channel: ChanRandom, seed: 16, iterations: 4, stall_percent: 10
                      });
      cases.push_back('{k: 1024, channel: ChanStrong, seed: 17, iterations: 4,
                      stall_percent: 10});
      cases.push_back('{k: 1088, channel: ChanRandom, seed: 8, iterations: 4, stall_percent: 15
                      });
      cases.push_back('{k: 1088, channel: ChanAwgn, seed: 9, iterations: 5, stall_percent: 10
                      });
      cases.push_back('{k: 1088, channel: ChanStrong, seed: 10, iterations: 6,
                      stall_percent: 10});
      cases.push_back('{k: 6144, channel: ChanRandom, seed: 11, iterations: 4,
                      stall_percent: 10});
      cases.push_back('{k: 6144, channel: ChanAwgn, seed: 12, iterations: 4, stall_percent: 0
                      });
      cases.push_back('{k: 8192, channel: ChanRandom, seed: 13, iterations: 4,
                      stall_percent: 10});
      cases.push_back('{k: 8192, channel: ChanStrong, seed: 14, iterations: 6, stall_percent: 5
                      });
      cases.push_back('{k: 8192, channel: ChanZero, seed: 15, iterations: 4, stall_percent: 0
                      });
    end else begin
      cases.push_back('{k: 256, channel: ChanRandom, seed: 21, iterations: 4, stall_percent: 15
                      });
      cases.push_back('{k: 256, channel: ChanStrong, seed: 22, iterations: 6, stall_percent: 15
                      });
      cases.push_back('{k: 320, channel: ChanRandom, seed: 23, iterations: 4, stall_percent: 0
                      });
      cases.push_back('{k: 1088, channel: ChanAwgn, seed: 24, iterations: 4, stall_percent: 15
                      });
      cases.push_back('{k: 2048, channel: ChanRandom, seed: 25, iterations: 4,
                      stall_percent: 10});
      cases.push_back('{k: 4032, channel: ChanStrong, seed: 26, iterations: 4,
                      stall_percent: 10});
      cases.push_back('{k: 4032, channel: ChanZero, seed: 27, iterations: 4, stall_percent: 0
                      });
    end

    // Double-binary runs: K=256 has one short sub-window per decoder, K=576 a last
    // sub-window of 4 couples, and the strong channel saturates the LLRs and drives the
    // extrinsics into the a-priori clip
    if (NumSiso == 8) begin
      db_cases.push_back('{k: 256, channel: ChanRandom, seed: 41, iterations: 4,
                         stall_percent: 10});
      db_cases.push_back('{k: 256, channel: ChanStrong, seed: 42, iterations: 6,
                         stall_percent: 15});
      db_cases.push_back('{k: 576, channel: ChanRandom, seed: 43, iterations: 4,
                         stall_percent: 15});
      db_cases.push_back('{k: 576, channel: ChanStrong, seed: 44, iterations: 6,
                         stall_percent: 10});
      db_cases.push_back('{k: 1024, channel: ChanAwgn, seed: 45, iterations: 5,
                         stall_percent: 10});
      db_cases.push_back('{k: 1024, channel: ChanStrong, seed: 46, iterations: 6,
                         stall_percent: 0});
      db_cases.push_back('{k: 6144, channel: ChanRandom, seed: 47, iterations: 4,
                         stall_percent: 10});
      db_cases.push_back('{k: 6144, channel: ChanStrong, seed: 48, iterations: 4,
                         stall_percent: 0});
      db_cases.push_back('{k: 8192, channel: ChanStrong, seed: 49, iterations: 4,
                         stall_percent: 5});
      db_cases.push_back('{k: 8192, channel: ChanAwgn, seed: 50, iterations: 4,
                         stall_percent: 0});
    end else begin
      db_cases.push_back('{k: 256, channel: ChanRandom, seed: 61, iterations: 4,
                         stall_percent: 15});
      db_cases.push_back('{k: 576, channel: ChanStrong, seed: 62, iterations: 6,
                         stall_percent: 10});
      db_cases.push_back('{k: 1024, channel: ChanAwgn, seed: 63, iterations: 4,
                         stall_percent: 15});
      db_cases.push_back('{k: 6144, channel: ChanStrong, seed: 64, iterations: 4,
                         stall_percent: 10});
      db_cases.push_back('{k: 8192, channel: ChanRandom, seed: 65, iterations: 3,
                         stall_percent: 0});
    end

    // Log-MAP runs of both codes. The strong channel saturates the LLRs and, over three or
    // more iterations, the extrinsics, and it drives the double-binary a-priori values into
    // the clip of the mode. Both builds run it at every K below for both codes. K=576 has a
    // last sub-window of 4 couples or 2 pairs per decoder.
    if (NumSiso == 8) begin
      lm_cases.push_back('{k: 256, channel: ChanStrong, seed: 201, iterations: 6,
                         stall_percent: 15});
      lm_cases.push_back('{k: 576, channel: ChanRandom, seed: 202, iterations: 4,
                         stall_percent: 10});
      lm_cases.push_back('{k: 576, channel: ChanStrong, seed: 203, iterations: 6,
                         stall_percent: 10});
      lm_cases.push_back('{k: 1024, channel: ChanAwgn, seed: 204, iterations: 5,
                         stall_percent: 10});
      lm_cases.push_back('{k: 1024, channel: ChanStrong, seed: 205, iterations: 6,
                         stall_percent: 0});
      lm_cases.push_back('{k: 6144, channel: ChanStrong, seed: 206, iterations: 4,
                         stall_percent: 10});
      lm_cases.push_back('{k: 6144, channel: ChanAwgn, seed: 207, iterations: 4,
                         stall_percent: 0});
      lm_cases.push_back('{k: 8192, channel: ChanStrong, seed: 208, iterations: 6,
                         stall_percent: 5});
      lm_cases.push_back('{k: 8192, channel: ChanRandom, seed: 209, iterations: 4,
                         stall_percent: 0});
      lm_db_cases.push_back('{k: 256, channel: ChanStrong, seed: 211, iterations: 6,
                            stall_percent: 15});
      lm_db_cases.push_back('{k: 576, channel: ChanRandom, seed: 212, iterations: 4,
                            stall_percent: 15});
      lm_db_cases.push_back('{k: 576, channel: ChanStrong, seed: 213, iterations: 6,
                            stall_percent: 10});
      lm_db_cases.push_back('{k: 1024, channel: ChanAwgn, seed: 214, iterations: 5,
                            stall_percent: 10});
      lm_db_cases.push_back('{k: 1024, channel: ChanStrong, seed: 215, iterations: 6,
                            stall_percent: 0});
      lm_db_cases.push_back('{k: 6144, channel: ChanStrong, seed: 216, iterations: 4,
                            stall_percent: 0});
      lm_db_cases.push_back('{k: 6144, channel: ChanRandom, seed: 217, iterations: 4,
                            stall_percent: 10});
      lm_db_cases.push_back('{k: 8192, channel: ChanStrong, seed: 218, iterations: 4,
                            stall_percent: 5});
      lm_db_cases.push_back('{k: 8192, channel: ChanAwgn, seed: 219, iterations: 4,
                            stall_percent: 0});
    end else begin
      lm_cases.push_back('{k: 256, channel: ChanStrong, seed: 231, iterations: 6,
                         stall_percent: 15});
      lm_cases.push_back('{k: 576, channel: ChanRandom, seed: 232, iterations: 4,
                         stall_percent: 10});
      lm_cases.push_back('{k: 1024, channel: ChanAwgn, seed: 233, iterations: 4,
                         stall_percent: 15});
      lm_cases.push_back('{k: 6144, channel: ChanStrong, seed: 234, iterations: 4,
                         stall_percent: 10});
      lm_cases.push_back('{k: 8192, channel: ChanRandom, seed: 235, iterations: 3,
                         stall_percent: 0});
      lm_cases.push_back('{k: 576, channel: ChanStrong, seed: 236, iterations: 4,
                         stall_percent: 10});
      lm_cases.push_back('{k: 1024, channel: ChanStrong, seed: 237, iterations: 4,
                         stall_percent: 0});
      lm_cases.push_back('{k: 8192, channel: ChanStrong, seed: 238, iterations: 3,
                         stall_percent: 5});
      lm_db_cases.push_back('{k: 256, channel: ChanRandom, seed: 241, iterations: 4,
                            stall_percent: 15});
      lm_db_cases.push_back('{k: 576, channel: ChanStrong, seed: 242, iterations: 6,
                            stall_percent: 10});
      lm_db_cases.push_back('{k: 1024, channel: ChanAwgn, seed: 243, iterations: 4,
                            stall_percent: 15});
      lm_db_cases.push_back('{k: 6144, channel: ChanStrong, seed: 244, iterations: 4,
                            stall_percent: 10});
      lm_db_cases.push_back('{k: 8192, channel: ChanRandom, seed: 245, iterations: 3,
                            stall_percent: 0});
      lm_db_cases.push_back('{k: 256, channel: ChanStrong, seed: 246, iterations: 6,
                            stall_percent: 15});
      lm_db_cases.push_back('{k: 1024, channel: ChanStrong, seed: 247, iterations: 4,
                            stall_percent: 0});
      lm_db_cases.push_back('{k: 8192, channel: ChanStrong, seed: 248, iterations: 3,
                            stall_percent: 5});
    end

    process::self().srandom(1);
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    foreach (cases[n]) run_case(cases[n], CodeBinary, n == 3);
    foreach (db_cases[n]) run_case(db_cases[n], CodeDoubleBinary, n == 2);

    // A binary job after double-binary ones, which left their own boundary metrics behind
    run_case('{k: 1088, channel: ChanStrong, seed: 70, iterations: 4, stall_percent: 10},
             CodeBinary, 1'b0);

    // Log-MAP jobs, each code's second one with an abort inside its first half-iteration
    foreach (lm_cases[n]) run_case(lm_cases[n], CodeBinary, n == 1, 1'b1);
    foreach (lm_db_cases[n]) run_case(lm_db_cases[n], CodeDoubleBinary, n == 1, 1'b1);

    // Mode changes between jobs, and a max-log job after a log-MAP job aborted in mid-job
    run_mode_change(
        '{k: 1024, channel: ChanStrong, seed: 250, iterations: 4, stall_percent: 0},
        CodeBinary);
    run_mode_change(
        '{k: 1024, channel: ChanStrong, seed: 251, iterations: 4, stall_percent: 0},
        CodeDoubleBinary);
    run_abort_then_max_log(
        '{k: 1024, channel: ChanAwgn, seed: 252, iterations: 6, stall_percent: 10},
        '{k: 1024, channel: ChanAwgn, seed: 253, iterations: 4, stall_percent: 10}, CodeBinary,
        3);
    run_abort_then_max_log(
        '{k: 576, channel: ChanStrong, seed: 254, iterations: 6, stall_percent: 10},
        '{k: 576, channel: ChanStrong, seed: 255, iterations: 4, stall_percent: 10},
        CodeDoubleBinary, 4);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "tb_siso_array: %0d cases failed", failed);
    $finish;
  end

endmodule

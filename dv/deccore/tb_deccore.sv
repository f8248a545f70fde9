// Decoder core testbench: whole decodes through the real core against the reference model
module tb_deccore;
  import wk_pkg::*;
  import wk_model_dpi_pkg::*;

  parameter int NumSiso = 8;

  localparam int LaneBits = KMax / NumSiso;
  localparam int PairWidth = $clog2(LaneBits / 2);
  localparam int MaxJobs = 240;
  localparam int MaxPayload = (KMax - 24) / 8;
  localparam int NumSlots = 4;
  localparam longint OutBase = 48'h1000_0000;
  localparam longint OutStride = 48'h1_0000;
  localparam int JobWatchdog = 200000;
  localparam int MaxReports = 8;

  // Model output fields of the soft-output export, and its planes in the bench
  localparam int OutExportSys = 3;
  localparam int OutExportPar = 4;
  localparam int PlaneSys = 0;
  localparam int PlanePar1 = 1;
  localparam int PlanePar2 = 2;

  // Fill and drain allowance of a half-iteration per code
  localparam int BinaryFill = 40;
  localparam int DoubleBinaryFill = 56;

  // Smallest stored extrinsic whose scaled value exceeds the double-binary a-priori clip
  localparam int DbClipFrom = (4 * DbAprClip + 4) / 3;
  localparam int DbClipFromLogMap = (4 * DbAprClipLogMap + 4) / 3;

  // Channel LLR units per nat. Log-MAP jobs run at the scale that the correction table
  // assumes, and max-log jobs keep the scale of their existing cases.
  localparam real MaxLogScale = 2.0;
  localparam real LogMapScale = 4.0;

  localparam int ChanAwgn = 0;
  localparam int ChanRandom = 1;
  localparam int ChanSaturated = 2;
  localparam int ChanZero = 3;

  // Stopping wanted from the seed search
  localparam int WantAny = 0;
  localparam int WantDecoder1 = 1;
  localparam int WantDecoder2 = 2;
  localparam int WantLimit = 3;

  // Abort points
  localparam int AbortNone = 0;
  localparam int AbortDecode = 1;
  localparam int AbortDrain = 2;

  typedef struct {
    string name;
    int code;
    bit log_map;
    int k;
    int rv;
    int e;
    bit custom;
    int p;
    int q[4];
    int channel;
    real snr;
    int seed;
    int max_iter;
    bit early_term;
    int want;
    int abort_at;
    int abort_cycles;
    bit dma_error;
    bit need_cf;
    bit hold_drain;
    bit mode_check;
    bit export_soft;
  } case_t;

  // Job record
  typedef struct {
    case_t c;
    int slot;
    int buf_sel;
    int seed;
    bit ready;
    bit started;
    bit released;
    bit retired;
    bit aborted;
    bit failed;
    string why;
    int exp_half_iters;
    int exp_crc_pass;
    int exp_crc_rem;
    int exp_conflict;
    int lk_cf;
    longint t_start;
    longint t_first_hi;
    longint t_last_hi;
    longint t_pass;
    longint t_released;
    longint t_next_hi;
    bit next_waiting;
    int max_hi;
    int num_hi;
    bit interleaved_serial;
    bit next_decoded;
    longint hold_release;
    bit pass_behind_hold;
    int model_half;
    int reads_checked;
    int writes_checked;
    int mismatches;
    int saturated_ext;
    int clipped_apr;
    int saturated_llr;
    int mode_diffs;
    int exports_checked;
    int export_high;
    int export_low;
  } job_rec_t;

  case_t cases[$];
  job_rec_t jobs[MaxJobs];
  chandle step_model[MaxJobs];
  int num_jobs;
  bit long_run;
  string long_text;

  logic clk;
  logic rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Interfaces as in the top level
  wk_tbl_if tbl ();
  wk_dec_if dec ();
  wk_dma_wr_if out_wr ();
  wk_llr_wr_if #(.NumSiso(NumSiso)) llr_wr ();
  wk_llr_rb_if #(.NumSiso(NumSiso)) llr_rb ();

  // No write-back read-out in this bench
  assign llr_rb.valid = 1'b0;
  assign llr_rb.buf_sel = 1'b0;
  assign llr_rb.stream = '0;
  assign llr_rb.pair = '0;
  assign llr_rb.odd = 1'b0;
  wk_siso_ctl_if siso_ctl ();
  wk_siso_mem_if #(.NumSiso(NumSiso)) siso_mem ();
  wk_mem_ctl_if #(.NumSiso(NumSiso)) mem_ctl ();
  wk_route_if #(.NumSiso(NumSiso)) route ();

  wk_il_agen #(
      .NumSiso(NumSiso)
  ) u_il_agen (
      .clk  (clk),
      .rst_n(rst_n),
      .tbl  (tbl.agen),
      .mctl (mem_ctl.agen),
      .smem (siso_mem.monitor),
      .route(route.agen)
  );

  wk_llr_mem #(
      .NumSiso(NumSiso)
  ) u_llr_mem (
      .clk   (clk),
      .rst_n (rst_n),
      .llr_wr(llr_wr.mem),
      .llr_rb(llr_rb.mem),
      .smem  (siso_mem.mem),
      .mctl  (mem_ctl.mem),
      .route (route.mem)
  );

  wk_siso_array #(
      .NumSiso(NumSiso)
  ) u_siso_array (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (siso_ctl.siso),
      .smem (siso_mem.siso)
  );

  wk_iter_ctrl #(
      .NumSiso(NumSiso)
  ) u_iter_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .dec   (dec.unit),
      .sctl  (siso_ctl.ctrl),
      .mctl  (mem_ctl.ctrl),
      .smem  (siso_mem.monitor),
      .out_wr(out_wr.client)
  );

  // Cycle count and watchdog
  longint last_progress;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    if (rst_n && (cycle - last_progress > JobWatchdog)) begin
      $display("ERROR: watchdog, no job progress for %0d cycles at cycle %0d", JobWatchdog, cycle);
      finish_run(1);
    end
  end

  // Case list
  function automatic void add_case(string name, int k, int max_iter, bit early_term, int channel,
                                   real snr, int seed, int want = WantAny, int rv = 0, int e = 0);
    case_t c;
    c.name = name;
    c.code = int'(CodeBinary);
    c.log_map = 1'b0;
    c.k = k;
    c.rv = rv;
    c.e = (e == 0) ? 3 * k + 12 : e;
    c.custom = 1'b0;
    c.p = 0;
    c.q = '{0, 0, 0, 0};
    c.channel = channel;
    c.snr = snr;
    c.seed = seed;
    c.max_iter = max_iter;
    c.early_term = early_term;
    c.want = want;
    c.abort_at = AbortNone;
    c.abort_cycles = 0;
    c.dma_error = 1'b0;
    c.need_cf = 1'b0;
    c.hold_drain = 1'b0;
    c.mode_check = 1'b0;
    c.export_soft = 1'b0;
    cases.push_back(c);
  endfunction

  // Double-binary case, whose full burst is Ncb = 3K
  function automatic void add_db_case(string name, int k, int max_iter, bit early_term, int channel,
                                      real snr, int seed, int want = WantAny, int rv = 0,
                                      int e = 0);
    add_case(name, k, max_iter, early_term, channel, snr, seed, want, rv, (e == 0) ? 3 * k : e);
    cases[$].code = int'(CodeDoubleBinary);
  endfunction

  function automatic void set_log_map();
    cases[$].log_map = 1'b1;
  endfunction

  // A job of a mode change: sent at the log-MAP scale in either mode, and decoded by the model
  // in both modes, which must differ
  function automatic void set_mode_check();
    cases[$].mode_check = 1'b1;
  endfunction

  function automatic void set_export();
    cases[$].export_soft = 1'b1;
  endfunction

  function automatic void set_entry(int p, int q0, int q1, int q2, int q3);
    cases[$].custom = 1'b1;
    cases[$].p = p;
    cases[$].q = '{q0, q1, q2, q3};
  endfunction

  function automatic void build_cases();
    if (NumSiso == 8) begin
      add_case("k256_et", 256, 8, 1, ChanAwgn, -1.0, 11);
      add_case("k320_bytes", 320, 2, 0, ChanAwgn, 0.0, 12);
      add_case("k512_et", 512, 6, 1, ChanAwgn, -2.0, 13);
      add_case("k1024_et_off", 1024, 2, 0, ChanAwgn, -1.0, 14);
      add_case("k1088_bytes", 1088, 2, 1, ChanAwgn, -1.0, 15);
      add_case("k6144_limit1", 6144, 1, 0, ChanAwgn, -1.0, 16);
      add_case("k8192_limit1", 8192, 1, 1, ChanAwgn, -1.0, 17);
      add_case("k256_limit16", 256, 16, 0, ChanAwgn, -4.0, 18);
      add_case("k512_limit1_et", 512, 1, 1, ChanAwgn, 0.0, 19);
      add_case("k512_stop_dec1", 512, 8, 1, ChanAwgn, -3.0, 100, WantDecoder1);
      add_case("k512_stop_dec2", 512, 8, 1, ChanAwgn, -3.0, 200, WantDecoder2);
      add_case("k1024_stop_dec1", 1024, 8, 1, ChanAwgn, -3.5, 300, WantDecoder1);
      add_case("k1024_stop_dec2", 1024, 8, 1, ChanAwgn, -3.5, 400, WantDecoder2);
      add_case("k384_zero_burst", 384, 3, 1, ChanZero, 0.0, 20);
      add_case("k640_random_llr", 640, 2, 1, ChanRandom, 0.0, 21);
      add_case("k1024_saturated", 1024, 4, 0, ChanSaturated, 0.0, 22);
      add_case("k256_saturated_et", 256, 6, 1, ChanSaturated, 0.0, 23);
      add_case("k256_entry_p45", 256, 3, 0, ChanAwgn, -1.0, 24);
      set_entry(45, 0, 8, 4, 12);
      add_case("k1024_entry_p_over_l", 1024, 3, 1, ChanAwgn, -2.0, 25);
      set_entry(301, 4, 132, 520, 904);
      add_case("k1024_entry_q_odd", 1024, 3, 0, ChanAwgn, -1.0, 26);
      set_entry(301, 1, 129, 517, 901);
      add_case("k2048_entry_q_odd_et", 2048, 4, 1, ChanAwgn, -2.0, 27);
      set_entry(1203, 3, 263, 1027, 1551);
      add_case("k1088_rv2_punct", 1088, 3, 1, ChanAwgn, 1.0, 28, WantAny, 2, 1400);
      add_case("k512_abort_decode", 512, 8, 0, ChanAwgn, -1.0, 29);
      cases[$].abort_at = AbortDecode;
      cases[$].abort_cycles = 150;
      add_case("k512_after_abort", 512, 2, 1, ChanAwgn, -1.0, 30);
      add_case("k1024_abort_drain", 1024, 1, 0, ChanAwgn, -1.0, 31);
      cases[$].abort_at = AbortDrain;
      add_case("k512_write_error", 512, 2, 1, ChanAwgn, -1.0, 32);
      cases[$].dma_error = 1'b1;
      add_case("k256_after_error", 256, 2, 1, ChanAwgn, -1.0, 33);
      add_case("k8192_mixed_q", 8192, 16, 0, ChanAwgn, 0.0, 34);
      set_entry(1, 0, 1, 3, 0);
      add_case("k6144_six_iter_a", 6144, 6, 0, ChanAwgn, -1.0, 40);
      add_case("k6144_six_iter_b", 6144, 6, 0, ChanAwgn, -1.0, 41);
      add_case("k512_six_iter_a", 512, 6, 0, ChanAwgn, -1.0, 42);
      add_case("k512_six_iter_b", 512, 6, 0, ChanAwgn, -1.0, 43);
      // A contention-free entry keeps the descriptor's limit above the conflict budget
      add_case("k8192_cf_limit8", 8192, 8, 0, ChanAwgn, -1.0, 46);
      cases[$].need_cf = 1'b1;
      // The next job's output pass meets a drain held by the sink
      add_case("k4096_drain_held", 4096, 2, 0, ChanAwgn, -1.0, 47);
      cases[$].hold_drain = 1'b1;
      add_case("k6144_pass_after_held", 6144, 2, 0, ChanAwgn, -1.0, 48);
      add_db_cases_n8();
      if (long_run) begin
        add_case("k8192_limit16", 8192, 16, 0, ChanAwgn, -3.0, 44);
        add_case("k8192_stop_dec2", 8192, 8, 1, ChanAwgn, -3.5, 500, WantDecoder2);
        add_case("k6144_stop_dec1", 6144, 8, 1, ChanAwgn, -3.5, 600, WantDecoder1);
        add_case("k4096_entry_q_odd", 4096, 4, 1, ChanAwgn, -2.0, 45);
        set_entry(1201, 1, 1025, 2049, 3073);
      end
    end else begin
      add_case("n2_k256_et", 256, 6, 1, ChanAwgn, -1.0, 51);
      add_case("n2_k512_stop_dec2", 512, 8, 1, ChanAwgn, -3.0, 520, WantDecoder2);
      add_case("n2_k1024_stop_dec1", 1024, 8, 1, ChanAwgn, -3.5, 530, WantDecoder1);
      add_case("n2_k1088_bytes", 1088, 2, 0, ChanAwgn, -1.0, 52);
      add_case("n2_k1024_q_odd", 1024, 2, 1, ChanAwgn, -1.0, 53);
      set_entry(301, 1, 129, 517, 901);
      add_case("n2_k2048_limit1", 2048, 1, 0, ChanAwgn, -1.0, 54);
      add_case("n2_k4032_limit1", 4032, 1, 1, ChanAwgn, -1.0, 55);
      add_case("n2_k4032_cf_limit16", 4032, 16, 0, ChanAwgn, -1.0, 56);
      cases[$].need_cf = 1'b1;
      add_case("n2_k2048_drain_held", 2048, 2, 0, ChanAwgn, -1.0, 57);
      cases[$].hold_drain = 1'b1;
      add_case("n2_k2048_pass_after_held", 2048, 2, 0, ChanAwgn, -1.0, 58);
      add_db_cases_n2();
    end
    if (NumSiso == 8) begin
      add_lm_cases_n8();
      add_export_cases_n8();
    end else begin
      add_lm_cases_n2();
      add_export_cases_n2();
    end
    if (long_run) begin
      add_sweep(48);
      add_db_sweep(24);
      add_mode_sweep(24);
    end
  endfunction

  // Export jobs of both codes and modes, stopped on decoder 1, on decoder 2 and at the limit,
  // with early termination on and off, mixed with jobs without export
  function automatic void add_export_cases_n8();
    add_case("x_k512_stop_dec1", 512, 8, 1, ChanAwgn, -3.0, 3100, WantDecoder1);
    set_export();
    add_case("x_k512_stop_dec2", 512, 8, 1, ChanAwgn, -3.0, 3200, WantDecoder2);
    set_export();
    add_case("k512_after_export", 512, 2, 1, ChanAwgn, -1.0, 3250);
    add_case("x_k1024_limit_et_off", 1024, 3, 0, ChanAwgn, -1.0, 3260);
    set_export();
    add_case("x_k1024_limit_et", 1024, 3, 1, ChanAwgn, -5.0, 3270, WantLimit);
    set_export();
    add_case("x_k1024_saturated", 1024, 4, 0, ChanSaturated, 0.0, 3280);
    set_export();
    add_case("x_lm_k1024_stop_dec2", 1024, 8, 1, ChanAwgn, -3.5, 3300, WantDecoder2);
    set_log_map();
    set_export();
    add_case("x_lm_k512_stop_dec1", 512, 8, 1, ChanAwgn, -3.0, 3400, WantDecoder1);
    set_log_map();
    set_export();
    add_case("x_lm_k8192_saturated", 8192, 3, 0, ChanSaturated, 0.0, 3450);
    set_log_map();
    set_export();
    add_db_case("x_db_k512_stop_dec1", 512, 8, 1, ChanAwgn, -3.0, 3500, WantDecoder1);
    set_export();
    add_db_case("x_db_k1024_stop_dec2", 1024, 8, 1, ChanAwgn, -3.5, 3600, WantDecoder2);
    set_export();
    add_db_case("x_db_k1024_limit", 1024, 3, 1, ChanAwgn, -5.0, 3700, WantLimit);
    set_export();
    add_db_case("x_db_k6144_et_off", 6144, 4, 0, ChanAwgn, -1.0, 3750);
    set_export();
    add_db_case("x_lm_db_k1024_stop_dec2", 1024, 8, 1, ChanAwgn, -3.5, 3800, WantDecoder2);
    set_log_map();
    set_export();
    add_db_case("x_lm_db_k512_stop_dec1", 512, 8, 1, ChanAwgn, -3.0, 3900, WantDecoder1);
    set_log_map();
    set_export();
    add_db_case("x_lm_db_k1024_saturated", 1024, 4, 0, ChanSaturated, 0.0, 3950);
    set_log_map();
    set_export();
    add_case("x_k512_abort_decode", 512, 8, 0, ChanAwgn, -1.0, 3960);
    set_export();
    cases[$].abort_at = AbortDecode;
    cases[$].abort_cycles = 150;
    add_case("k512_after_export_abort", 512, 2, 1, ChanAwgn, -1.0, 3970);
  endfunction

  function automatic void add_export_cases_n2();
    add_case("x_n2_k512_stop_dec2", 512, 8, 1, ChanAwgn, -3.0, 4100, WantDecoder2);
    set_export();
    add_case("x_n2_k1024_stop_dec1", 1024, 8, 1, ChanAwgn, -3.5, 4200, WantDecoder1);
    set_log_map();
    set_export();
    add_case("n2_k512_after_export", 512, 2, 1, ChanAwgn, -1.0, 4250);
    add_case("x_n2_k1024_saturated", 1024, 3, 0, ChanSaturated, 0.0, 4300);
    set_export();
    add_case("x_n2_k4032_limit1", 4032, 1, 1, ChanAwgn, -1.0, 4350);
    set_export();
    add_db_case("x_n2_db_k512_stop_dec1", 512, 8, 1, ChanAwgn, -3.0, 4400, WantDecoder1);
    set_export();
    add_db_case("x_n2_db_k1024_stop_dec2", 1024, 8, 1, ChanAwgn, -3.5, 4500, WantDecoder2);
    set_log_map();
    set_export();
    add_db_case("x_n2_db_k1024_limit_et_off", 1024, 3, 0, ChanAwgn, -1.0, 4600);
    set_export();
    add_db_case("x_n2_db_k1024_saturated", 1024, 3, 0, ChanSaturated, 0.0, 4700);
    set_log_map();
    set_export();
  endfunction

  // Log-MAP decodes of both codes, with max-log jobs between them so that the mode changes
  // from one job to the next on the same decoders
  function automatic void add_lm_cases_n8();
    add_case("lm_k256_et", 256, 8, 1, ChanAwgn, -1.0, 211);
    set_log_map();
    set_mode_check();
    add_case("lm_k576_et_off", 576, 3, 0, ChanAwgn, -1.0, 212);
    set_log_map();
    add_case("lm_k1024_et", 1024, 8, 1, ChanAwgn, -2.0, 213);
    set_log_map();
    add_case("lm_k1024_et_off", 1024, 2, 0, ChanAwgn, -1.0, 214);
    set_log_map();
    add_case("lm_k6144_et", 6144, 4, 1, ChanAwgn, -1.0, 215);
    set_log_map();
    add_case("lm_k8192_et_off", 8192, 2, 0, ChanAwgn, -1.0, 216);
    set_log_map();
    add_case("lm_k8192_et", 8192, 3, 1, ChanAwgn, -1.0, 217);
    set_log_map();
    add_case("lm_k512_stop_dec1", 512, 8, 1, ChanAwgn, -3.0, 2100, WantDecoder1);
    set_log_map();
    add_case("lm_k512_stop_dec2", 512, 8, 1, ChanAwgn, -3.0, 2200, WantDecoder2);
    set_log_map();
    add_case("lm_k1024_limit", 1024, 3, 1, ChanAwgn, -5.0, 2300, WantLimit);
    set_log_map();
    add_case("lm_k1024_saturated", 1024, 4, 0, ChanSaturated, 0.0, 218);
    set_log_map();
    add_case("lm_k256_saturated", 256, 4, 0, ChanSaturated, 0.0, 270);
    set_log_map();
    add_case("lm_k576_saturated", 576, 4, 0, ChanSaturated, 0.0, 271);
    set_log_map();
    add_case("lm_k6144_saturated", 6144, 4, 0, ChanSaturated, 0.0, 272);
    set_log_map();
    add_case("lm_k8192_saturated", 8192, 3, 0, ChanSaturated, 0.0, 273);
    set_log_map();
    add_db_case("lm_db_k256_et", 256, 8, 1, ChanAwgn, -1.0, 221);
    set_log_map();
    add_db_case("lm_db_k576_et_off", 576, 3, 0, ChanAwgn, -1.0, 222);
    set_log_map();
    add_db_case("lm_db_k1024_et", 1024, 8, 1, ChanAwgn, -2.0, 223);
    set_log_map();
    add_db_case("lm_db_k6144_et", 6144, 4, 1, ChanAwgn, -1.0, 224);
    set_log_map();
    add_db_case("lm_db_k8192_et_off", 8192, 2, 0, ChanAwgn, -1.0, 225);
    set_log_map();
    add_db_case("lm_db_k8192_et", 8192, 3, 1, ChanAwgn, -1.0, 226);
    set_log_map();
    add_db_case("lm_db_k512_stop_dec1", 512, 8, 1, ChanAwgn, -3.0, 2400, WantDecoder1);
    set_log_map();
    add_db_case("lm_db_k1024_stop_dec2", 1024, 8, 1, ChanAwgn, -3.5, 2500, WantDecoder2);
    set_log_map();
    add_db_case("lm_db_k1024_limit", 1024, 3, 1, ChanAwgn, -5.0, 2600, WantLimit);
    set_log_map();
    add_db_case("lm_db_k1024_saturated", 1024, 4, 0, ChanSaturated, 0.0, 227);
    set_log_map();
    add_db_case("lm_db_k256_saturated", 256, 4, 0, ChanSaturated, 0.0, 274);
    set_log_map();
    add_db_case("lm_db_k576_saturated", 576, 4, 0, ChanSaturated, 0.0, 275);
    set_log_map();
    add_db_case("lm_db_k6144_saturated", 6144, 4, 0, ChanSaturated, 0.0, 276);
    set_log_map();
    add_db_case("lm_db_k8192_saturated", 8192, 3, 0, ChanSaturated, 0.0, 277);
    set_log_map();
    // Aborted in decode with reads and writes in flight, then a max-log job
    add_case("lm_k512_abort_decode", 512, 8, 0, ChanAwgn, -1.0, 228);
    set_log_map();
    cases[$].abort_at = AbortDecode;
    cases[$].abort_cycles = 150;
    add_case("ml_k512_after_lm_abort", 512, 2, 1, ChanAwgn, -1.0, 229);
    set_mode_check();
    add_db_case("lm_db_k1024_abort_decode", 1024, 8, 0, ChanAwgn, -1.0, 230);
    set_log_map();
    cases[$].abort_at = AbortDecode;
    cases[$].abort_cycles = 170;
    add_db_case("ml_db_k1024_after_lm_abort", 1024, 3, 1, ChanAwgn, -1.0, 231);
    set_mode_check();
    add_case("mode_k1024_bin_ml", 1024, 3, 0, ChanAwgn, -1.0, 232);
    set_mode_check();
    add_case("mode_k1024_bin_lm", 1024, 3, 0, ChanAwgn, -1.0, 232);
    set_log_map();
    set_mode_check();
    add_case("mode_k1024_bin_ml_again", 1024, 3, 0, ChanAwgn, -1.0, 232);
    set_mode_check();
    add_db_case("mode_k1024_db_lm", 1024, 3, 0, ChanAwgn, -1.0, 233);
    set_log_map();
    set_mode_check();
    add_db_case("mode_k1024_db_ml", 1024, 3, 0, ChanAwgn, -1.0, 233);
    set_mode_check();
    add_db_case("mode_k1024_db_lm_again", 1024, 3, 0, ChanAwgn, -1.0, 233);
    set_log_map();
    set_mode_check();
    add_case("mode_k1024_bin_lm_et", 1024, 3, 1, ChanAwgn, -2.0, 234);
    set_log_map();
    set_mode_check();
    add_db_case("mode_k1024_db_ml_et", 1024, 3, 1, ChanAwgn, -2.0, 235);
    set_mode_check();
    // Six-iteration decodes, whose clocks per half-iteration must equal the max-log ones
    add_case("lm_k6144_six_iter", 6144, 6, 0, ChanAwgn, -1.0, 240);
    set_log_map();
    add_case("lm_k512_six_iter", 512, 6, 0, ChanAwgn, -1.0, 242);
    set_log_map();
    add_db_case("lm_db_k6144_six_iter", 6144, 6, 0, ChanAwgn, -1.0, 244);
    set_log_map();
    add_db_case("lm_db_k512_six_iter", 512, 6, 0, ChanAwgn, -1.0, 246);
    set_log_map();
  endfunction

  function automatic void add_lm_cases_n2();
    add_case("lm_n2_k256_et", 256, 6, 1, ChanAwgn, -1.0, 251);
    set_log_map();
    set_mode_check();
    add_case("lm_n2_k1024_stop_dec1", 1024, 8, 1, ChanAwgn, -3.5, 2700, WantDecoder1);
    set_log_map();
    add_case("lm_n2_k4032_limit1", 4032, 1, 1, ChanAwgn, -1.0, 252);
    set_log_map();
    add_case("lm_n2_k1024_saturated", 1024, 4, 0, ChanSaturated, 0.0, 253);
    set_log_map();
    add_db_case("lm_n2_db_k576_et_off", 576, 3, 0, ChanAwgn, -1.0, 254);
    set_log_map();
    add_db_case("lm_n2_db_k512_stop_dec2", 512, 8, 1, ChanAwgn, -3.0, 2800, WantDecoder2);
    set_log_map();
    add_db_case("lm_n2_db_k1024_saturated", 1024, 4, 0, ChanSaturated, 0.0, 255);
    set_log_map();
    add_case("lm_n2_k256_saturated", 256, 4, 0, ChanSaturated, 0.0, 280);
    set_log_map();
    add_case("lm_n2_k576_saturated", 576, 4, 0, ChanSaturated, 0.0, 281);
    set_log_map();
    add_case("lm_n2_k4032_saturated", 4032, 3, 0, ChanSaturated, 0.0, 282);
    set_log_map();
    add_db_case("lm_n2_db_k256_saturated", 256, 4, 0, ChanSaturated, 0.0, 283);
    set_log_map();
    add_db_case("lm_n2_db_k576_saturated", 576, 4, 0, ChanSaturated, 0.0, 284);
    set_log_map();
    add_db_case("lm_n2_db_k3968_saturated", 3968, 3, 0, ChanSaturated, 0.0, 285);
    set_log_map();
    add_case("lm_n2_k6144_saturated", 6144, 3, 0, ChanSaturated, 0.0, 286);
    set_log_map();
    add_case("lm_n2_k8192_saturated", 8192, 3, 0, ChanSaturated, 0.0, 287);
    set_log_map();
    add_db_case("lm_n2_db_k6144_saturated", 6144, 3, 0, ChanSaturated, 0.0, 288);
    set_log_map();
    add_db_case("lm_n2_db_k8192_saturated", 8192, 3, 0, ChanSaturated, 0.0, 289);
    set_log_map();
    add_db_case("lm_n2_db_k3968_limit1", 3968, 1, 1, ChanAwgn, -1.0, 256);
    set_log_map();
    add_case("ml_n2_mode_k1024_bin", 1024, 2, 0, ChanAwgn, -1.0, 257);
    set_mode_check();
    add_case("lm_n2_mode_k1024_bin", 1024, 2, 0, ChanAwgn, -1.0, 258);
    set_log_map();
    set_mode_check();
    add_db_case("ml_n2_mode_k1024_db", 1024, 2, 1, ChanAwgn, -1.0, 259);
    set_mode_check();
    add_db_case("lm_n2_mode_k1024_db", 1024, 2, 1, ChanAwgn, -1.0, 260);
    set_log_map();
    set_mode_check();
    add_case("ml_n2_mode_k1024_bin_after", 1024, 2, 1, ChanAwgn, -1.0, 261);
    set_mode_check();
    add_case("lm_n2_k512_abort_decode", 512, 8, 0, ChanAwgn, -1.0, 262);
    set_log_map();
    cases[$].abort_at = AbortDecode;
    cases[$].abort_cycles = 300;
    add_case("ml_n2_k512_after_lm_abort", 512, 2, 1, ChanAwgn, -1.0, 263);
    set_mode_check();
    add_db_case("lm_n2_db_k512_six_iter", 512, 6, 0, ChanAwgn, -1.0, 264);
    set_log_map();
  endfunction

  // Seeded random jobs of either code in either mode
  function automatic void add_mode_sweep(int count);
    int unsigned state;
    int k;
    int k_max;
    bit db;
    state = 32'h10C0_5EED;
    k_max = (NumSiso == 2) ? 4032 : KMax;
    for (int n = 0; n < count; n++) begin
      state = state * 32'd1664525 + 32'd1013904223;
      db = (state >> 28) % 2 == 1;
      do begin
        state = state * 32'd1664525 + 32'd1013904223;
        k = 256 + 64 * int'((state >> 8) % 32'((k_max - 256) / 64 + 1));
      end while (db && k % DbNoCirculationK == 0);
      state = state * 32'd1664525 + 32'd1013904223;
      if (db) begin
        add_db_case($sformatf("mode_sweep_db_%0d", n), k, 1 + int'((state >> 8) % 32'd8),
                    (state >> 20) % 2 == 1, ChanAwgn, -4.0 + real'((state >> 24) % 32'd50) / 10.0,
                    3000 + n);
      end else begin
        add_case($sformatf("mode_sweep_%0d", n), k, 1 + int'((state >> 8) % 32'd8),
                 (state >> 20) % 2 == 1, ChanAwgn, -4.0 + real'((state >> 24) % 32'd50) / 10.0,
                 3000 + n);
      end
      if ((state >> 16) % 4 != 0) set_log_map();
    end
  endfunction

  // Double-binary decodes. K=256 gives each decoder one sub-window of 16 couples and K=576
  // a last sub-window of 4. Binary and double-binary jobs of one K alternate, so that the
  // boundary storage and the third extrinsic array of one job meet the next.
  function automatic void add_db_cases_n8();
    add_db_case("db_k256_et", 256, 8, 1, ChanAwgn, -1.0, 111);
    add_db_case("db_k576_et_off", 576, 3, 0, ChanAwgn, -1.0, 112);
    add_db_case("db_k576_et", 576, 8, 1, ChanAwgn, -2.0, 113);
    add_db_case("db_k1024_et", 1024, 8, 1, ChanAwgn, -2.0, 114);
    add_db_case("db_k1024_et_off", 1024, 2, 0, ChanAwgn, -1.0, 115);
    add_db_case("db_k6144_et", 6144, 4, 1, ChanAwgn, -1.0, 116);
    add_db_case("db_k8192_et_off", 8192, 2, 0, ChanAwgn, -1.0, 117);
    add_db_case("db_k8192_et", 8192, 3, 1, ChanAwgn, -1.0, 118);
    add_db_case("db_k512_stop_dec1", 512, 8, 1, ChanAwgn, -3.0, 1100, WantDecoder1);
    add_db_case("db_k512_stop_dec2", 512, 8, 1, ChanAwgn, -3.0, 1200, WantDecoder2);
    add_db_case("db_k1024_stop_dec2", 1024, 8, 1, ChanAwgn, -3.5, 1300, WantDecoder2);
    add_db_case("db_k1024_stop_dec1", 1024, 8, 1, ChanAwgn, -3.5, 1400, WantDecoder1);
    add_db_case("db_k1024_limit", 1024, 3, 1, ChanAwgn, -5.0, 1500, WantLimit);
    add_db_case("db_k1024_saturated", 1024, 4, 0, ChanSaturated, 0.0, 122);
    add_db_case("db_k256_saturated_et", 256, 6, 1, ChanSaturated, 0.0, 123);
    add_db_case("db_k384_zero_burst", 384, 3, 1, ChanZero, 0.0, 124);
    add_db_case("db_k640_random_llr", 640, 2, 1, ChanRandom, 0.0, 125);
    add_db_case("db_k1024_entry_p45", 1024, 3, 1, ChanAwgn, -2.0, 127);
    set_entry(45, 0, 8, 4, 12);
    add_db_case("db_k1088_rv3_wrap", 1088, 3, 1, ChanAwgn, 1.0, 126, WantAny, 3, 1306);
    // Aborted in the interleaved half-iteration with reads and writes in flight
    add_db_case("db_k1024_abort_decode", 1024, 8, 0, ChanAwgn, -1.0, 128);
    cases[$].abort_at = AbortDecode;
    cases[$].abort_cycles = 170;
    add_db_case("db_k1024_after_abort", 1024, 3, 1, ChanAwgn, -1.0, 129);
    add_case("mix_k1024_bin_a", 1024, 3, 0, ChanAwgn, -1.0, 130);
    add_db_case("mix_k1024_db_a", 1024, 3, 0, ChanAwgn, -1.0, 131);
    add_case("mix_k1024_bin_b", 1024, 3, 1, ChanAwgn, -2.0, 132);
    add_db_case("mix_k1024_db_b", 1024, 3, 1, ChanAwgn, -2.0, 133);
    add_db_case("mix_k1024_db_c", 1024, 3, 0, ChanSaturated, 0.0, 134);
    add_case("mix_k1024_bin_c", 1024, 2, 0, ChanAwgn, -1.0, 135);
    add_db_case("mix_k256_db", 256, 2, 0, ChanAwgn, -1.0, 136);
    add_case("mix_k256_bin", 256, 2, 0, ChanAwgn, -1.0, 137);
    add_db_case("db_k6144_six_iter_a", 6144, 6, 0, ChanAwgn, -1.0, 140);
    add_db_case("db_k6144_six_iter_b", 6144, 6, 0, ChanAwgn, -1.0, 141);
    add_db_case("db_k512_six_iter_a", 512, 6, 0, ChanAwgn, -1.0, 142);
    add_db_case("db_k512_six_iter_b", 512, 6, 0, ChanAwgn, -1.0, 143);
    if (long_run) begin
      add_db_case("db_k8192_limit16", 8192, 16, 0, ChanAwgn, -3.0, 144);
      add_db_case("db_k8192_stop_dec2", 8192, 8, 1, ChanAwgn, -3.5, 1600, WantDecoder2);
      add_db_case("db_k6144_stop_dec1", 6144, 8, 1, ChanAwgn, -3.5, 1700, WantDecoder1);
    end
  endfunction

  // The reduced build has L = K/4 couples, so its last sub-window holds 16 or 32 couples
  function automatic void add_db_cases_n2();
    add_db_case("n2_db_k256_et", 256, 6, 1, ChanAwgn, -1.0, 151);
    add_db_case("n2_db_k576_et_off", 576, 3, 0, ChanAwgn, -1.0, 152);
    add_db_case("n2_db_k512_stop_dec2", 512, 8, 1, ChanAwgn, -3.0, 1520, WantDecoder2);
    add_db_case("n2_db_k1024_stop_dec1", 1024, 8, 1, ChanAwgn, -3.5, 1530, WantDecoder1);
    add_db_case("n2_db_k3968_limit1", 3968, 1, 1, ChanAwgn, -1.0, 153);
    add_db_case("n2_db_k1024_saturated", 1024, 4, 0, ChanSaturated, 0.0, 154);
    add_db_case("n2_db_k384_zero_burst", 384, 3, 1, ChanZero, 0.0, 155);
    add_case("n2_mix_k1024_bin", 1024, 2, 0, ChanAwgn, -1.0, 156);
    add_db_case("n2_mix_k1024_db", 1024, 2, 1, ChanAwgn, -1.0, 157);
    add_case("n2_mix_k1024_bin_after", 1024, 2, 1, ChanAwgn, -1.0, 158);
    add_db_case("n2_db_k512_six_iter", 512, 6, 0, ChanAwgn, -1.0, 159);
  endfunction

  // Seeded random double-binary jobs, binary ones between them, K a multiple of 448 skipped
  function automatic void add_db_sweep(int count);
    int unsigned state;
    int k;
    int k_max;
    state = 32'h0DB0_5EED;
    k_max = (NumSiso == 2) ? 4032 : KMax;
    for (int n = 0; n < count; n++) begin
      do begin
        state = state * 32'd1664525 + 32'd1013904223;
        k = 256 + 64 * int'((state >> 8) % 32'((k_max - 256) / 64 + 1));
      end while (k % DbNoCirculationK == 0);
      state = state * 32'd1664525 + 32'd1013904223;
      if (n % 3 == 2) begin
        add_case($sformatf("db_sweep_bin_%0d", n), k, 1 + int'((state >> 8) % 32'd4),
                 (state >> 20) % 2 == 1, ChanAwgn, -3.0 + real'((state >> 24) % 32'd40) / 10.0,
                 2000 + n);
      end else begin
        add_db_case($sformatf("db_sweep_%0d", n), k, 1 + int'((state >> 8) % 32'd8),
                    (state >> 20) % 2 == 1, ChanAwgn, -4.0 + real'((state >> 24) % 32'd50) / 10.0,
                    2000 + n);
      end
    end
  endfunction

  // Seeded random jobs: block size, limit, stopping and channel
  function automatic void add_sweep(int count);
    int unsigned state;
    int k;
    int k_max;
    state = 32'h0DEC_0DE5;
    // Segment lengths of the reduced build fit its 11-bit field only up to K=4032
    k_max = (NumSiso == 2) ? 4032 : KMax;
    for (int n = 0; n < count; n++) begin
      state = state * 32'd1664525 + 32'd1013904223;
      k = 256 + 64 * int'((state >> 8) % 32'((k_max - 256) / 64 + 1));
      if (n % 2 == 0) begin
        k = 256 + 64 * int'((state >> 12) % 32'd16);
      end
      state = state * 32'd1664525 + 32'd1013904223;
      add_case($sformatf("sweep_%0d", n), k, 1 + int'((state >> 8) % 32'd8), (state >> 20) % 2 == 1,
               ChanAwgn, -4.0 + real'((state >> 24) % 32'd50) / 10.0, 1000 + n);
    end
  endfunction

  // Verdicts
  int passed;
  int failed;

  // A check named in +known= (comma-separated) is a listed known issue, reported but not failed
  function automatic bit known_issue(string name);
    string list;
    int n;
    if (!$value$plusargs("known=%s", list)) return 1'b0;
    n = name.len();
    for (int i = 0; i + n <= list.len(); i++) begin
      bit whole;
      whole = (i == 0 || list[i-1] == ",") && (i + n == list.len() || list[i+n] == ",");
      if (whole && list.substr(i, i + n - 1) == name) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void job_fail(int j, string why);
    if (!jobs[j].failed) begin
      jobs[j].why = why;
    end
    jobs[j].failed = 1'b1;
    $display("ERROR: job %0d (%s): %s", j, jobs[j].c.name, why);
  endfunction

  task automatic finish_run(bit watchdog);
    int budget_hi;
    int budget_pass;
    int pass_switch;
    int hi_over;
    int pass_over;
    string hi_worst;
    string pass_worst;
    int db_hi_over;
    string db_hi_worst;
    bit db_seen;
    passed = 0;
    failed = 0;
    hi_over = -1000000;
    pass_over = -1000000;
    db_hi_over = -1000000;
    db_seen = 1'b0;
    $display("");
    $display("%-24s %5s %3s %2s %9s %5s %6s %5s %6s %6s %6s  %s", "case", "K", "N", "ET", "halfs",
             "hi", "budget", "pass", "switch", "budget", "job", "verdict");
    for (int j = 0; j < num_jobs; j++) begin
      budget_hi = jobs[j].c.k / (2 * NumSiso)
          + ((jobs[j].c.code == int'(CodeDoubleBinary)) ? DoubleBinaryFill : BinaryFill);
      budget_pass = jobs[j].c.k / (2 * NumSiso) + 50;
      pass_switch = int'(jobs[j].t_released - jobs[j].t_pass);
      if (jobs[j].next_waiting) begin
        pass_switch = int'(jobs[j].t_next_hi - jobs[j].t_pass);
      end
      if (!jobs[j].retired && !jobs[j].failed) begin
        job_fail(j, watchdog ? "not finished at the watchdog" : "not finished");
      end
      if (jobs[j].retired && !jobs[j].aborted) begin
        if (jobs[j].c.code == int'(CodeDoubleBinary)) begin
          db_seen = 1'b1;
          if (jobs[j].max_hi - budget_hi > db_hi_over) begin
            db_hi_over  = jobs[j].max_hi - budget_hi;
            db_hi_worst = jobs[j].c.name;
          end
        end else if (!jobs[j].interleaved_serial && jobs[j].max_hi - budget_hi > hi_over) begin
          hi_over  = jobs[j].max_hi - budget_hi;
          hi_worst = jobs[j].c.name;
        end
        if (pass_switch - budget_pass > pass_over) begin
          pass_over  = pass_switch - budget_pass;
          pass_worst = jobs[j].c.name;
        end
      end
      $display(
          "%-24s %5d %3d %2d %4d/%-4d %5d %6d %5d %6s %6d %6s  %s", jobs[j].c.name, jobs[j].c.k,
          jobs[j].c.max_iter, jobs[j].c.early_term, jobs[j].exp_half_iters, jobs[j].num_hi,
          jobs[j].max_hi, budget_hi, int'(jobs[j].t_released - jobs[j].t_pass),
          jobs[j].next_waiting ? $sformatf("%0d", int'(jobs[j].t_next_hi - jobs[j].t_released))
          : "-", budget_pass, jobs[j].next_waiting ? $sformatf
          ("%0d", int'(jobs[j].t_next_hi - jobs[j].t_first_hi)) : "-",
          jobs[j].failed ? {"FAIL ", jobs[j].why} : (jobs[j].aborted ? "pass (aborted)" : "pass"));
      if (jobs[j].failed) begin
        failed++;
      end else begin
        passed++;
      end
    end
    if (num_jobs == 0) begin
      failed++;
    end

    // Step monitor totals
    begin
      longint reads;
      longint writes;
      longint mismatches;
      reads = 0;
      writes = 0;
      mismatches = 0;
      for (int j = 0; j < num_jobs; j++) begin
        reads += jobs[j].reads_checked;
        writes += jobs[j].writes_checked;
        mismatches += jobs[j].mismatches;
      end
      $display("");
      $display("step monitor: %0d reads and %0d writes checked against the model, %0d mismatches",
               reads, writes, mismatches);
    end

    // Throughput budget, worst case over the decodes that are not serialized
    $display("");
    $display("budget half-iteration: worst %0d clocks over K/%0d+40 (%s), serialized jobs excluded",
             hi_over, 2 * NumSiso, hi_worst);
    $display("budget output pass and switch: worst %0d clocks over K/%0d+50 (%s)", pass_over,
             2 * NumSiso, pass_worst);
    if (hi_over > 0) begin
      if (known_issue("budget_half_iteration")) begin
        $display("KNOWN budget_half_iteration: listed in the known issues");
      end else begin
        $display("FAIL budget_half_iteration");
        failed++;
      end
    end else begin
      $display("pass budget_half_iteration");
      passed++;
    end
    if (pass_over > 0) begin
      $display("FAIL budget_pass_switch");
      failed++;
    end else begin
      $display("pass budget_pass_switch");
      passed++;
    end
    if (db_seen) begin
      report_db_timing();
      $display("budget double-binary half-iteration: worst %0d clocks over K/%0d+%0d (%s)",
               db_hi_over, 2 * NumSiso, DoubleBinaryFill, db_hi_worst);
      if (db_hi_over > 0) begin
        $display("FAIL budget_db_half_iteration");
        failed++;
      end else begin
        $display("pass budget_db_half_iteration");
        passed++;
      end
    end
    if (check_mode_timing()) begin
      $display("pass mode_clock_count");
      passed++;
    end else begin
      $display("FAIL mode_clock_count");
      failed++;
    end
    $display("");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "decoder core test failed");
    end
    $finish;
  endtask

  // Clocks per half-iteration of the six-iteration double-binary decodes, beside the binary
  // decodes of the same K
  task automatic report_db_timing();
    int fill;
    string code;
    $display("");
    for (int j = 0; j < num_jobs; j++) begin
      fill = (jobs[j].c.code == int'(CodeDoubleBinary)) ? DoubleBinaryFill : BinaryFill;
      code = code_name(jobs[j].c.code);
      if (jobs[j].c.log_map) code = {"log-MAP ", code};
      if (jobs[j].c.max_iter == 6 && !jobs[j].c.early_term && jobs[j].retired
          && !jobs[j].aborted && jobs[j].c.channel == ChanAwgn) begin
        $display("%s K=%0d: %0d clocks per half-iteration against K/%0d+%0d = %0d (%s)", code,
                 jobs[j].c.k, jobs[j].max_hi, 2 * NumSiso, fill,
                 jobs[j].c.k / (2 * NumSiso) + fill, jobs[j].c.name);
      end
    end
  endtask

  // The mode changes no clock count: a six-iteration log-MAP decode takes the clocks per
  // half-iteration of a max-log decode of the same code and K. Sweep jobs may have no such
  // partner and are then listed as not compared.
  function automatic bit check_mode_timing();
    int compared;
    bit ok;
    compared = 0;
    ok = 1'b1;
    $display("");
    for (int j = 0; j < num_jobs; j++) begin
      int match;
      if (!six_iteration_timing(j) || !jobs[j].c.log_map) continue;
      match = -1;
      for (int i = 0; i < num_jobs; i++) begin
        if (six_iteration_timing(
                i
            ) && !jobs[i].c.log_map && jobs[i].c.code == jobs[j].c.code &&
                jobs[i].c.k == jobs[j].c.k) begin
          match = i;
        end
      end
      if (match < 0) begin
        $display("%s: not compared, no max-log decode of the same code and K", jobs[j].c.name);
        continue;
      end
      compared++;
      $display("%s K=%0d: %0d clocks per half-iteration in log-MAP mode, %0d in max-log mode (%s)",
               code_name(jobs[j].c.code), jobs[j].c.k, jobs[j].max_hi, jobs[match].max_hi,
               jobs[match].c.name);
      if (jobs[j].max_hi != jobs[match].max_hi) ok = 1'b0;
    end
    if (compared == 0) begin
      $display("no six-iteration log-MAP decode to compare");
      ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic bit six_iteration_timing(int j);
    return jobs[j].c.max_iter == 6 && !jobs[j].c.early_term && jobs[j].retired
        && !jobs[j].aborted && !jobs[j].failed && jobs[j].c.channel == ChanAwgn;
  endfunction

  // Table registers side
  task automatic commit_entry(int index, int p, int q0, int q1, int q2, int q3, int bank = 0);
    tbl.commit_valid <= 1'b1;
    tbl.commit_bank <= 1'(bank);
    tbl.commit_index <= TableIndexWidth'(index);
    tbl.commit_entry.p <= IlWidth'(p);
    tbl.commit_entry.q[0] <= IlWidth'(q0);
    tbl.commit_entry.q[1] <= IlWidth'(q1);
    tbl.commit_entry.q[2] <= IlWidth'(q2);
    tbl.commit_entry.q[3] <= IlWidth'(q3);
    @(posedge clk);
    tbl.commit_valid <= 1'b0;
    @(posedge clk);
    while (tbl.commit_busy) begin
      @(posedge clk);
    end
  endtask

  // Load of one job's LLRs, one offset of every segment per clock
  task automatic load_llrs(int j);
    int k;
    int seg;
    k   = jobs[j].c.k;
    seg = k / NumSiso;
    for (int stream = 0; stream < 3; stream++) begin
      for (int pair = 0; pair < seg / 2; pair++) begin
        for (int odd = 0; odd < 2; odd++) begin
          llr_wr.valid <= 1'b1;
          llr_wr.buf_sel <= 1'(jobs[j].buf_sel);
          llr_wr.stream <= 2'(stream);
          llr_wr.pair <= PairWidth'(pair);
          llr_wr.odd <= 1'(odd);
          for (int d = 0; d < NumSiso; d++) begin
            llr_wr.data[d] <= LlrWidth'(slot_llr[jobs[j].slot][stream][d*seg+2*pair+odd]);
          end
          @(posedge clk);
        end
      end
    end
    llr_wr.valid <= 1'b0;
    for (int m = 0; m < NumTail; m++) begin
      llr_wr.tail_valid <= 1'b1;
      llr_wr.tail_index <= 4'(m);
      llr_wr.tail_data  <= LlrWidth'(slot_llr[jobs[j].slot][3][m]);
      @(posedge clk);
    end
    llr_wr.tail_valid <= 1'b0;
  endtask

  // Model side of the jobs in flight, one slot per context
  byte unsigned payload[MaxPayload];
  byte unsigned decoded[MaxPayload];
  byte unsigned cbits[NcbMax];
  byte unsigned burst_bits[NcbMax];
  byte burst_llr[NcbMax];
  byte no_store[NcbMax];
  byte cb[NcbMax];
  byte slot_llr[NumSlots][4][KMax];
  byte unsigned slot_bytes[NumSlots][MaxPayload];
  int unsigned lcg_state;

  function automatic int unsigned lcg_next();
    lcg_state = lcg_state * 32'd1664525 + 32'd1013904223;
    return lcg_state >> 8;
  endfunction

  // Payload, encoding, channel and the model's decode for one seed
  function automatic int model_job(int j, int p, int q[4], int seed);
    case_t c;
    int rc;
    int half_iters;
    int crc_pass;
    int crc_rem;
    int conflict;
    c = jobs[j].c;
    lcg_state = 32'(seed) ^ 32'h5EED_0000 ^ 32'(c.k);
    for (int n = 0; n < (c.k - 24) / 8; n++) begin
      payload[n] = 8'(lcg_next());
    end
    if (c.code == int'(CodeDoubleBinary)) begin
      wk_dpi_encode_code(c.code, c.k, p, q[0], q[1], q[2], q[3], payload, cbits);
      wk_dpi_rate_match_code(c.code, c.k, c.rv, c.e, cbits, burst_bits);
    end else begin
      wk_dpi_encode(c.k, p, q[0], q[1], q[2], q[3], payload, cbits);
      wk_dpi_rate_match(c.k, c.rv, c.e, cbits, burst_bits);
    end
    case (c.channel)
      ChanAwgn:
      wk_dpi_awgn(longint'(seed), c.snr, (c.log_map || c.mode_check) ? LogMapScale : MaxLogScale,
                  c.e, burst_bits, burst_llr);
      ChanRandom: begin
        for (int n = 0; n < c.e; n++) begin
          burst_llr[n] = 8'(int'(lcg_next() % 63) - 31);
        end
      end
      ChanSaturated: begin
        // Full-scale LLRs with one sign in 40 flipped, so that the decoder has work to do
        for (int n = 0; n < c.e; n++) begin
          burst_llr[n] = ((burst_bits[n] != 0) ^ ((lcg_next() % 40) == 0)) ? -8'sd31 : 8'sd31;
        end
      end
      default: begin
        for (int n = 0; n < c.e; n++) begin
          burst_llr[n] = 0;
        end
      end
    endcase
    if (c.log_map) begin
      wk_dpi_derate_code(c.code, c.k, c.rv, c.e, burst_llr, no_store, 0, cb);
      rc = wk_dpi_decode_mode(
          c.code,
          1,
          c.k,
          NumSiso,
          p,
          q[0],
          q[1],
          q[2],
          q[3],
          c.max_iter,
          int'(c.early_term),
          cb,
          decoded,
          half_iters,
          crc_pass,
          crc_rem,
          conflict
      );
      jobs[j].exp_half_iters = half_iters;
      jobs[j].exp_crc_pass = crc_pass;
      jobs[j].exp_crc_rem = crc_rem;
      jobs[j].exp_conflict = conflict;
      return rc;
    end
    if (c.code == int'(CodeDoubleBinary)) begin
      wk_dpi_derate_code(c.code, c.k, c.rv, c.e, burst_llr, no_store, 0, cb);
      rc = wk_dpi_decode_code(
          c.code,
          c.k,
          NumSiso,
          p,
          q[0],
          q[1],
          q[2],
          q[3],
          c.max_iter,
          int'(c.early_term),
          cb,
          decoded,
          half_iters,
          crc_pass,
          crc_rem,
          conflict
      );
      jobs[j].exp_half_iters = half_iters;
      jobs[j].exp_crc_pass = crc_pass;
      jobs[j].exp_crc_rem = crc_rem;
      jobs[j].exp_conflict = conflict;
      return rc;
    end
    wk_dpi_derate(c.k, c.rv, c.e, burst_llr, no_store, 0, cb);
    rc = wk_dpi_decode(
        c.k,
        NumSiso,
        p,
        q[0],
        q[1],
        q[2],
        q[3],
        c.max_iter,
        int'(c.early_term),
        cb,
        decoded,
        half_iters,
        crc_pass,
        crc_rem,
        conflict
    );
    jobs[j].exp_half_iters = half_iters;
    jobs[j].exp_crc_pass = crc_pass;
    jobs[j].exp_crc_rem = crc_rem;
    jobs[j].exp_conflict = conflict;
    return rc;
  endfunction

  // Model job with a seed that gives the wanted stop
  function automatic bit prepare_job(int j);
    int p;
    int q[4];
    int cf;
    int spread;
    int ok;
    int rc;
    int halfs;
    case_t c;
    c = jobs[j].c;
    if (c.custom) begin
      p = c.p;
      q = c.q;
    end else if (c.code == int'(CodeDoubleBinary)) begin
      rc = wk_dpi_db_tbl_default(c.k / 64 - 1, p, q[0], q[1], q[2], q[3]);
    end else begin
      rc = wk_dpi_tbl_default(c.k / 64 - 1, p, q[0], q[1], q[2], q[3]);
    end
    if (c.code == int'(CodeDoubleBinary)) begin
      // Every double-binary bijection is contention-free
      ok = wk_dpi_db_tbl_check(c.k, p, q[0], q[1], q[2], q[3], spread);
      cf = ok;
    end else begin
      ok = wk_dpi_tbl_check(c.k, p, q[0], q[1], q[2], q[3], cf, spread);
    end
    if (ok != 1) begin
      job_fail(j, "entry is not a bijection in the model");
      return 1'b0;
    end
    for (int attempt = 0; attempt < 400; attempt++) begin
      jobs[j].seed = c.seed + attempt;
      rc = model_job(j, p, q, jobs[j].seed);
      if (rc != 0) begin
        job_fail(j, "model refused the job");
        return 1'b0;
      end
      halfs = jobs[j].exp_half_iters;
      if (c.want == WantAny) break;
      if (c.want == WantDecoder1 && halfs[0] == 1'b1) break;
      if (c.want == WantDecoder2 && halfs[0] == 1'b0 && halfs < 2 * c.max_iter) break;
      if (c.want == WantLimit && halfs == 2 * c.max_iter) break;
      if (attempt == 399) begin
        job_fail(j, "no seed gives the wanted stop");
        return 1'b0;
      end
    end
    if (c.code == int'(CodeDoubleBinary)) begin
      for (int stream = 0; stream < 3; stream++) begin
        for (int i = 0; i < c.k; i++) begin
          slot_llr[jobs[j].slot][stream][i] =
              8'(wk_dpi_stream_llr_code(c.code, c.k, cb, stream, i));
        end
      end
      // The code has no tail, so the tail LLRs get junk that the decode must not see
      for (int m = 0; m < NumTail; m++) begin
        slot_llr[jobs[j].slot][3][m] = 8'(int'(lcg_next() % 63) - 31);
      end
    end else begin
      for (int stream = 0; stream < 3; stream++) begin
        for (int i = 0; i < c.k; i++) begin
          slot_llr[jobs[j].slot][stream][i] = 8'(wk_dpi_stream_llr(c.k, cb, stream, i));
        end
      end
      for (int m = 0; m < NumTail; m++) begin
        slot_llr[jobs[j].slot][3][m] = 8'(wk_dpi_stream_llr(c.k, cb, 3, m));
      end
    end
    if (c.mode_check) begin
      jobs[j].mode_diffs = model_mode_diffs(j, p, q);
      $display("%s: %0d extrinsics and decisions differ between the modes in the model", c.name,
               jobs[j].mode_diffs);
      if (jobs[j].mode_diffs == 0) begin
        job_fail(j, "the model decodes the burst alike in both modes");
      end
    end
    if (c.log_map) begin
      step_model[j] = wk_dpi_dec_open_mode(c.code, 1, c.k, NumSiso, p, q[0], q[1], q[2], q[3],
                                           c.max_iter, 0, cb);
    end else begin
      step_model[j] =
          wk_dpi_dec_open_code(c.code, c.k, NumSiso, p, q[0], q[1], q[2], q[3], c.max_iter, 0, cb);
    end
    if (step_model[j] == null) begin
      job_fail(j, "the step-level model refused the job");
    end
    for (int n = 0; n < (c.k - 24) / 8; n++) begin
      slot_bytes[jobs[j].slot][n] = decoded[n];
    end
    jobs[j].interleaved_serial = (cf == 0);
    if (c.channel == ChanZero && jobs[j].exp_crc_pass != 0) begin
      job_fail(j, "the model passed the CRC of an all-zero burst");
    end
    return 1'b1;
  endfunction

  // Outputs of the half-iterations that the job runs, taken from the model in both modes over
  // the job's own channel LLRs, that differ between the modes. An aborted job is taken over
  // its whole limit.
  function automatic int model_mode_diffs(int j, int p, int q[4]);
    chandle mode_model[2];
    int halves;
    int diffs;
    case_t c;
    c = jobs[j].c;
    halves = (c.abort_at != AbortNone) ? 2 * c.max_iter : jobs[j].exp_half_iters;
    for (int m = 0; m < 2; m++) begin
      mode_model[m] = wk_dpi_dec_open_mode(c.code, m, c.k, NumSiso, p, q[0], q[1], q[2], q[3],
                                           c.max_iter, 0, cb);
    end
    if (mode_model[0] == null || mode_model[1] == null) begin
      job_fail(j, "the model refused the job in one of the modes");
      diffs = -1;
      halves = 0;
    end else begin
      diffs = 0;
    end
    for (int h = 0; h < halves; h++) begin
      wk_dpi_dec_run_half(mode_model[0], h);
      wk_dpi_dec_run_half(mode_model[1], h);
      for (int t = 0; t < c.k; t++) begin
        if (wk_dpi_dec_out(mode_model[0], OutExt, t) != wk_dpi_dec_out(mode_model[1], OutExt, t)
            || wk_dpi_dec_out(mode_model[0], OutDec, t)
            != wk_dpi_dec_out(mode_model[1], OutDec, t)) begin
          diffs++;
        end
      end
      if (c.code == int'(CodeDoubleBinary)) begin
        for (int step = 0; step < c.k / 2; step++) begin
          if (wk_dpi_dec_out(mode_model[0], OutExt11, step)
              != wk_dpi_dec_out(mode_model[1], OutExt11, step)) begin
            diffs++;
          end
        end
      end
    end
    for (int m = 0; m < 2; m++) begin
      if (mode_model[m] != null) wk_dpi_dec_close(mode_model[m]);
    end
    return diffs;
  endfunction

  // Scheduler: table, load, start, abort
  bit abort_busy;

  task automatic run_job(int j);
    int index;
    int p;
    int q[4];
    int rc;
    longint wait_start;
    index = jobs[j].c.k / 64 - 1;

    // Slot and buffer of older jobs
    wait_start = cycle;
    while ((j >= NumSlots && !jobs[j-NumSlots].retired)
        || (j >= 2 && !jobs[j-2].released && !jobs[j-2].retired)) begin
      @(posedge clk);
    end

    if (!prepare_job(j)) begin
      jobs[j].retired  = 1'b1;
      jobs[j].released = 1'b1;
      return;
    end

    // Table entry: commit, look up, restore
    if (jobs[j].c.custom) begin
      commit_entry(index, jobs[j].c.p, jobs[j].c.q[0], jobs[j].c.q[1], jobs[j].c.q[2],
                   jobs[j].c.q[3], jobs[j].c.code);
    end
    tbl.lk_valid <= 1'b1;
    tbl.lk_bank  <= 1'(jobs[j].c.code);
    tbl.lk_index <= TableIndexWidth'(index);
    @(posedge clk);
    tbl.lk_valid <= 1'b0;
    @(posedge clk);
    while (!tbl.lk_done) begin
      @(posedge clk);
    end
    dec.job <= '0;
    dec.job.entry <= tbl.lk_entry;
    dec.job.entry_cf <= tbl.lk_cf;
    jobs[j].lk_cf = int'(tbl.lk_cf);
    if (!tbl.lk_ok) begin
      job_fail(j, "table lookup returned an invalid entry");
    end
    if (jobs[j].c.need_cf && !tbl.lk_cf) begin
      job_fail(j, "the case needs a contention-free entry");
    end
    if (int'(tbl.lk_cf) == jobs[j].exp_conflict) begin
      job_fail(j, $sformatf(
               "table cf bit %0d but model conflict %0d", tbl.lk_cf, jobs[j].exp_conflict));
    end
    if (jobs[j].c.custom) begin
      if ((int'(tbl.lk_entry.p) != jobs[j].c.p)
          || (int'(tbl.lk_entry.q[1]) != jobs[j].c.q[1])) begin
        job_fail(j, "table lookup did not return the committed entry");
      end
      if (jobs[j].c.code == int'(CodeDoubleBinary)) begin
        rc = wk_dpi_db_tbl_default(index, p, q[0], q[1], q[2], q[3]);
      end else begin
        rc = wk_dpi_tbl_default(index, p, q[0], q[1], q[2], q[3]);
      end
      commit_entry(index, p, q[0], q[1], q[2], q[3], jobs[j].c.code);
    end

    load_llrs(j);

    // Start
    dec.job.ctx <= CtxWidth'(jobs[j].slot);
    dec.job.opcode <= OpDecode;
    dec.job.code <= code_e'(jobs[j].c.code);
    dec.job.log_map <= jobs[j].c.log_map;
    dec.job.k <= KWidth'(jobs[j].c.k);
    dec.job.max_iter <= 5'(jobs[j].c.max_iter);
    dec.job.early_term <= jobs[j].c.early_term;
    dec.job.export_soft <= jobs[j].c.export_soft;
    dec.job.out_addr <= AddrWidth'(OutBase + OutStride * j);
    dec.buf_sel <= 1'(jobs[j].buf_sel);
    dec.start_valid <= 1'b1;
    @(posedge clk);
    while (!dec.start_ready) begin
      @(posedge clk);
    end
    dec.start_valid <= 1'b0;
    jobs[j].started = 1'b1;
    jobs[j].t_start = cycle;
    last_progress   = cycle;

    if (jobs[j].c.abort_at != AbortNone) begin
      fork
        abort_job(j);
      join_none
    end
  endtask

  task automatic abort_job(int j);
    if (jobs[j].c.abort_at == AbortDecode) begin
      repeat (jobs[j].c.abort_cycles) @(posedge clk);
    end else begin
      // Wait for the drain to be stuck on the sink
      while (!(out_wr.req_valid === 1'b0 && sink_active && sink_job == j
          && sink_bytes[j] > 0)) begin
        @(posedge clk);
      end
    end
    while (abort_busy) begin
      @(posedge clk);
    end
    abort_busy = 1'b1;
    dec.abort_valid <= 1'b1;
    dec.abort_ctx   <= CtxWidth'(jobs[j].slot);
    @(posedge clk);
    dec.abort_valid <= 1'b0;
    while (!dec.abort_done) begin
      @(posedge clk);
    end
    jobs[j].aborted = 1'b1;
    jobs[j].retired = 1'b1;
    jobs[j].released = 1'b1;
    abort_busy = 1'b0;
    if (step_model[j] != null) begin
      wk_dpi_dec_close(step_model[j]);
      step_model[j] = null;
    end
    last_progress = cycle;
  endtask

  // Job index of the decode stage, for the cycle monitor
  int decode_job;
  int release_next;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dec.released) begin
        jobs[decode_job].t_released = cycle;
        jobs[decode_job].released = 1'b1;
        jobs[decode_job].next_waiting = dec.start_valid;
        last_progress = cycle;
        if (int'(dec.released_ctx) != jobs[decode_job].slot) begin
          job_fail(decode_job, "released carries the wrong context");
        end
        if (int'(dec.released_crc_pass) != jobs[decode_job].exp_crc_pass) begin
          job_fail(decode_job, $sformatf(
                   "released CRC pass %0d, model %0d",
                   dec.released_crc_pass,
                   jobs[decode_job].exp_crc_pass
                   ));
        end
        check_export_planes(decode_job);
      end
      if (siso_ctl.hi_start) begin
        if (jobs[decode_job].num_hi == 0) begin
          jobs[decode_job].t_first_hi = cycle;
          if (decode_job > 0 && !jobs[decode_job-1].aborted) begin
            jobs[decode_job-1].t_next_hi = cycle;
          end
        end else if (int'(cycle - jobs[decode_job].t_last_hi) > jobs[decode_job].max_hi) begin
          jobs[decode_job].max_hi = int'(cycle - jobs[decode_job].t_last_hi);
        end
        jobs[decode_job].t_last_hi = cycle;
        jobs[decode_job].num_hi = jobs[decode_job].num_hi + 1;
      end
      if (siso_ctl.hi_done && jobs[decode_job].pass_behind_hold
          && jobs[decode_job].num_hi == jobs[decode_job].exp_half_iters) begin
        jobs[decode_job-1].next_decoded = 1'b1;
      end
      if (mem_ctl.pl_valid && jobs[decode_job].t_pass == 0) begin
        jobs[decode_job].t_pass = cycle;
        // Behind a held drain the pass waits on the sink, which is not the decoder's time
        if (!jobs[decode_job].pass_behind_hold
            && int'(cycle - jobs[decode_job].t_last_hi) > jobs[decode_job].max_hi) begin
          jobs[decode_job].max_hi = int'(cycle - jobs[decode_job].t_last_hi);
        end
      end
      if (dec.start_valid && dec.start_ready) begin
        for (int j = 0; j < num_jobs; j++) begin
          if (OutBase + OutStride * j == longint'(dec.job.out_addr)) begin
            decode_job = j;
          end
        end
      end
    end
  end

  // Every read and write of the SISO array against the step-level model. The model runs
  // half-iteration h when the array starts it, so that a wrong result points at the first
  // half-iteration, decoder and step that went wrong, and reads against writes tell the
  // memories from the SISO array. The other decoder's decisions are not compared in h=0,
  // where the memories return whatever the copy held before and no stop rule looks at them.
  int monitor_job;
  bit monitor_on;
  int monitor_seg;
  int read_pairs  [$];

  // Export planes of the monitored job as the array wrote them, and as the model's last
  // half-iteration of each decoder left them
  byte written_x  [3][KMax];
  byte expected_x [3][KMax];

  function automatic string code_name(int code);
    return (code == int'(CodeDoubleBinary)) ? "double-binary" : "binary";
  endfunction

  function automatic void monitor_fail(int j, string what);
    jobs[j].mismatches++;
    if (jobs[j].mismatches <= MaxReports) begin
      $display("MISMATCH job %0d (%s) %s K=%0d seed=%0d h=%0d: %s", j, jobs[j].c.name, code_name(
               jobs[j].c.code), jobs[j].c.k, jobs[j].seed, jobs[j].model_half - 1, what);
    end
    if (!jobs[j].failed) begin
      job_fail(j, $sformatf("h=%0d %s", jobs[j].model_half - 1, what));
    end
  endfunction

  function automatic void check_read(int j, int pair);
    chandle model;
    int h;
    bit db;
    int clip_from;
    model = step_model[j];
    h = jobs[j].model_half - 1;
    db = (jobs[j].c.code == int'(CodeDoubleBinary));
    clip_from = jobs[j].c.log_map ? DbClipFromLogMap : DbClipFrom;
    jobs[j].reads_checked++;
    for (int lane = 0; lane < NumSiso; lane++) begin
      for (int e = 0; e < 2; e++) begin
        int t;
        int got [4];
        int want[4];
        t = lane * monitor_seg + 2 * pair + e;
        got[0] = int'(signed'(siso_mem.rd_sys[lane][e]));
        got[1] = int'(signed'(siso_mem.rd_par[lane][e]));
        got[2] = int'(signed'(siso_mem.rd_apr[lane][e]));
        got[3] = int'(siso_mem.rd_oth[lane][e]);
        want[0] = wk_dpi_dec_in(model, InSys, t);
        want[1] = wk_dpi_dec_in(model, InPar, t);
        want[2] = wk_dpi_dec_in(model, InApr, t);
        want[3] = wk_dpi_dec_in(model, InOth, t);
        if (db && (want[2] >= clip_from || want[2] <= -clip_from)) jobs[j].clipped_apr++;
        if (want[0] inside {-LlrMax, LlrMax} || want[1] inside {-LlrMax, LlrMax}) begin
          jobs[j].saturated_llr++;
        end
        if (got[0] != want[0] || got[1] != want[1] || got[2] != want[2]
            || (h > 0 && got[3] != want[3])) begin
          monitor_fail(j, $sformatf(
                       "read decoder %0d pair %0d step %0d: sys %0d par %0d apr %0d oth %0d, %s",
                       lane,
                       pair,
                       t,
                       got[0],
                       got[1],
                       got[2],
                       got[3],
                       $sformatf(
                           "model %0d %0d %0d %0d", want[0], want[1], want[2], want[3]
                       )
                       ));
        end
      end
      if (db) begin
        int got11;
        int want11;
        got11  = int'(signed'(siso_mem.rd_apr11[lane]));
        want11 = wk_dpi_dec_in(model, InApr11, lane * monitor_seg / 2 + pair);
        if (want11 >= clip_from || want11 <= -clip_from) jobs[j].clipped_apr++;
        if (got11 != want11) begin
          monitor_fail(
              j, $sformatf(
              "read decoder %0d couple %0d: apr11 %0d, model %0d", lane, pair, got11, want11));
        end
      end
    end
  endfunction

  function automatic void check_write(int j, int pair);
    chandle model;
    int h;
    bit db;
    model = step_model[j];
    h = jobs[j].model_half - 1;
    db = (jobs[j].c.code == int'(CodeDoubleBinary));
    jobs[j].writes_checked++;
    for (int lane = 0; lane < NumSiso; lane++) begin
      for (int e = 0; e < 2; e++) begin
        int t;
        int got [3];
        int want[3];
        t = lane * monitor_seg + 2 * pair + e;
        got[0] = int'(signed'(siso_mem.wr_ext[lane][e]));
        got[1] = int'(siso_mem.wr_dec[lane][e]);
        got[2] = int'(siso_mem.wr_oth[lane][e]);
        want[0] = wk_dpi_dec_out(model, OutExt, t);
        want[1] = wk_dpi_dec_out(model, OutDec, t);
        want[2] = wk_dpi_dec_in(model, InOth, t);
        if (want[0] == ExtMax || want[0] == -ExtMax) jobs[j].saturated_ext++;
        if (got[0] != want[0] || got[1] != want[1] || (h > 0 && got[2] != want[2])) begin
          monitor_fail(j, $sformatf(
                       "write decoder %0d pair %0d step %0d: ext %0d dec %0d oth %0d, %s",
                       lane,
                       pair,
                       t,
                       got[0],
                       got[1],
                       got[2],
                       $sformatf(
                           "model %0d %0d %0d", want[0], want[1], want[2]
                       )
                       ));
        end
      end
      if (db) begin
        int got11;
        int want11;
        got11  = int'(signed'(siso_mem.wr_ext11[lane]));
        want11 = wk_dpi_dec_out(model, OutExt11, lane * monitor_seg / 2 + pair);
        if (want11 == ExtMax || want11 == -ExtMax) jobs[j].saturated_ext++;
        if (got11 != want11) begin
          monitor_fail(
              j, $sformatf(
              "write decoder %0d couple %0d: ext11 %0d, model %0d", lane, pair, got11, want11));
        end
      end
    end
  endfunction

  // Export writes: with every extrinsic write of an export job and never otherwise, at the
  // write's pair, parity 2 in interleaved half-iterations, and bit-exact with the model
  function automatic void check_export(int j);
    chandle model;
    int h;
    bit natural;
    bit wanted;
    model = step_model[j];
    h = jobs[j].model_half - 1;
    natural = (h % 2 == 0);
    wanted = jobs[j].c.export_soft && siso_mem.wr_valid;
    if (siso_mem.exp_valid != wanted) begin
      monitor_fail(j, $sformatf(
                   "exp_valid %0d with wr_valid %0d, export %0d",
                   siso_mem.exp_valid,
                   siso_mem.wr_valid,
                   jobs[j].c.export_soft
                   ));
      return;
    end
    if (!wanted) return;
    if (siso_mem.exp_pair != siso_mem.wr_pair || siso_mem.exp_parity2 == natural) begin
      monitor_fail(j, $sformatf(
                   "export at pair %0d parity2 %0d, write at pair %0d",
                   siso_mem.exp_pair,
                   siso_mem.exp_parity2,
                   siso_mem.wr_pair
                   ));
    end
    jobs[j].exports_checked++;
    for (int lane = 0; lane < NumSiso; lane++) begin
      for (int e = 0; e < 2; e++) begin
        int t;
        int got [2];
        int want[2];
        t = lane * monitor_seg + 2 * int'(siso_mem.exp_pair) + e;
        got[0] = int'(signed'(siso_mem.exp_sys[lane][e]));
        got[1] = int'(signed'(siso_mem.exp_par[lane][e]));
        want[0] = wk_dpi_dec_out(model, OutExportSys, t);
        want[1] = wk_dpi_dec_out(model, OutExportPar, t);
        if (want[1] == LlrMax || (natural && want[0] == LlrMax)) jobs[j].export_high++;
        if (want[1] == -LlrMax || (natural && want[0] == -LlrMax)) jobs[j].export_low++;
        if (natural) begin
          written_x[PlaneSys][t]  = 8'(got[0]);
          written_x[PlanePar1][t] = 8'(got[1]);
        end else begin
          written_x[PlanePar2][t] = 8'(got[1]);
        end
        if (got[1] != want[1] || (natural && got[0] != want[0])) begin
          monitor_fail(j, $sformatf(
                       "export decoder %0d pair %0d step %0d: sys %0d par %0d, model %0d %0d",
                       lane,
                       siso_mem.exp_pair,
                       t,
                       got[0],
                       got[1],
                       want[0],
                       want[1]
                       ));
        end
      end
    end
  endfunction

  // The model's export values of the half-iteration just run become the expected planes
  function automatic void take_model_export(int j, int h);
    for (int t = 0; t < jobs[j].c.k; t++) begin
      if (h % 2 == 0) begin
        expected_x[PlaneSys][t]  = 8'(wk_dpi_dec_out(step_model[j], OutExportSys, t));
        expected_x[PlanePar1][t] = 8'(wk_dpi_dec_out(step_model[j], OutExportPar, t));
      end else begin
        expected_x[PlanePar2][t] = 8'(wk_dpi_dec_out(step_model[j], OutExportPar, t));
      end
    end
  endfunction

  // At release, every half-iteration that was started ran to its end: the job ran the
  // half-iterations that its stop implies, a stop on decoder 2 at h with the natural h+1,
  // and the written planes are those of each decoder's last half-iteration
  function automatic void check_export_planes(int j);
    int delivered;
    int limit;
    int halves;
    int planes;
    int wrong;
    delivered = jobs[j].exp_half_iters;
    limit = jobs[j].c.max_iter;
    if (jobs[j].c.code == int'(CodeBinary) && !jobs[j].lk_cf && ConflictBudget / jobs[j].c.k < limit)
    begin
      limit = ConflictBudget / jobs[j].c.k;
    end
    halves = (delivered % 2 == 1 || delivered == 2 * limit) ? delivered : delivered + 1;
    if (jobs[j].num_hi != halves) begin
      job_fail(j, $sformatf(
               "%0d half-iterations started for %0d delivered, expected %0d",
               jobs[j].num_hi,
               delivered,
               halves
               ));
    end
    if (!jobs[j].c.export_soft) return;
    planes = (halves > 1) ? 3 : 2;
    wrong = 0;
    for (int plane = 0; plane < planes; plane++) begin
      for (int t = 0; t < jobs[j].c.k; t++) begin
        if (written_x[plane][t] != expected_x[plane][t]) begin
          if (wrong < MaxReports) begin
            $display("MISMATCH job %0d (%s): export plane %0d position %0d is %0d, model %0d", j,
                     jobs[j].c.name, plane, t, written_x[plane][t], expected_x[plane][t]);
          end
          wrong++;
        end
      end
    end
    if (wrong != 0) begin
      job_fail(j, $sformatf("%0d export plane values differ from the model at release", wrong));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      monitor_on = 1'b0;
      read_pairs.delete();
    end else begin
      if (siso_ctl.abort) begin
        monitor_on = 1'b0;
        read_pairs.delete();
      end
      if (siso_ctl.hi_start) begin
        monitor_job = decode_job;
        monitor_seg = jobs[decode_job].c.k / NumSiso;
        monitor_on  = (step_model[decode_job] != null);
        if (read_pairs.size() != 0) begin
          job_fail(decode_job, $sformatf(
                   "%0d reads of the last half-iteration never returned", read_pairs.size()));
          read_pairs.delete();
        end
        if (monitor_on) begin
          wk_dpi_dec_run_half(step_model[decode_job], jobs[decode_job].model_half);
          if (jobs[decode_job].model_half == 0) begin
            for (int plane = 0; plane < 3; plane++) begin
              for (int t = 0; t < KMax; t++) begin
                written_x[plane][t]  = 8'sd127;
                expected_x[plane][t] = -8'sd127;
              end
            end
          end
          take_model_export(decode_job, jobs[decode_job].model_half);
        end
        jobs[decode_job].model_half++;
      end
      if (monitor_on && !siso_mem.stall) begin
        if (siso_mem.rd_data_valid) begin
          if (read_pairs.size() == 0) begin
            job_fail(monitor_job, "read data without a read");
          end else begin
            check_read(monitor_job, read_pairs.pop_front());
          end
        end
        if (siso_mem.rd_valid) begin
          read_pairs.push_back(int'(siso_mem.rd_pair));
        end
        if (siso_mem.wr_valid) begin
          check_write(monitor_job, int'(siso_mem.wr_pair));
        end
        if (siso_mem.wr_valid || siso_mem.exp_valid) begin
          check_export(monitor_job);
        end
      end
    end
  end

  // DMA write sink with random backpressure
  bit sink_active;
  int sink_job;
  int sink_len;
  int sink_done_timer;
  int sink_bytes[MaxJobs];
  logic [7:0] out_bytes[MaxJobs][MaxPayload];
  bit sink_error[MaxJobs];
  int sink_stall;

  // The sink stalls a stream after its first beat in the drain-abort case, and in a hold case
  // until the next job has decoded and had time for its whole output pass
  function automatic bit sink_held();
    if (!sink_active || sink_bytes[sink_job] == 0) return 1'b0;
    if (jobs[sink_job].c.abort_at == AbortDrain) return 1'b1;
    return jobs[sink_job].c.hold_drain
        && (jobs[sink_job].hold_release == 0 || cycle < jobs[sink_job].hold_release);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      out_wr.req_ready <= 1'b0;
      out_wr.dat_ready <= 1'b0;
      out_wr.done <= 1'b0;
      out_wr.done_error <= 1'b0;
      out_wr.busy <= 1'b0;
      out_wr.axi_pending <= 1'b0;
      out_wr.axi_beat <= 1'b0;
      sink_active = 1'b0;
      sink_done_timer = 0;
    end else begin
      out_wr.done <= 1'b0;
      out_wr.done_error <= 1'b0;
      out_wr.req_ready <= !sink_active && ($urandom_range(0, 3) != 0);
      out_wr.dat_ready <= ($urandom_range(0, 9) < 7) && !sink_held();
      if (sink_active && jobs[sink_job].c.hold_drain && jobs[sink_job].next_decoded
          && jobs[sink_job].hold_release == 0) begin
        if (sink_bytes[sink_job] == 0) begin
          job_fail(sink_job, "the next job decoded before the held stream began");
        end
        // The drain holds up to three beats in flight, so more must be left in the store
        if (sink_len - sink_bytes[sink_job] <= 3 * BeatBytes) begin
          job_fail(sink_job, $sformatf(
                   "only %0d bytes left in the held stream", sink_len - sink_bytes[sink_job]));
        end
        jobs[sink_job].hold_release = cycle + jobs[sink_job+1].c.k / (2 * NumSiso) + 100;
      end
      out_wr.axi_beat <= out_wr.dat_valid && out_wr.dat_ready;
      if (out_wr.req_valid && out_wr.req_ready) begin
        sink_job = int'((longint'(out_wr.req_addr) - OutBase) / OutStride);
        if (sink_job < 0 || sink_job >= num_jobs) begin
          $display("ERROR: output request to unknown address %h", out_wr.req_addr);
          finish_run(0);
        end
        sink_active = 1'b1;
        sink_len = int'(out_wr.req_len);
        sink_bytes[sink_job] = 0;
        out_wr.busy <= 1'b1;
        out_wr.axi_pending <= 1'b1;
        if (sink_len != (jobs[sink_job].c.k - 24) / 8) begin
          job_fail(sink_job, $sformatf("request length %0d", sink_len));
        end
      end
      if (out_wr.dat_valid && out_wr.dat_ready) begin
        if (!sink_active) begin
          $display("ERROR: output data without a request");
          finish_run(0);
        end
        for (int b = 0; b < int'(out_wr.dat_count); b++) begin
          if (sink_bytes[sink_job] < MaxPayload) begin
            out_bytes[sink_job][sink_bytes[sink_job]] = out_wr.dat_data[8*b+:8];
          end
          sink_bytes[sink_job]++;
        end
        if (out_wr.dat_last) begin
          if (sink_bytes[sink_job] != sink_len) begin
            job_fail(sink_job, $sformatf(
                     "stream carried %0d bytes for a length of %0d", sink_bytes[sink_job], sink_len
                     ));
          end
          sink_done_timer = 2 + $urandom_range(0, 40);
        end else if (sink_bytes[sink_job] >= sink_len) begin
          job_fail(sink_job, "stream ran past its length without last");
        end
        last_progress = cycle;
      end
      if (sink_done_timer == 1) begin
        out_wr.done <= 1'b1;
        out_wr.done_error <= jobs[sink_job].c.dma_error;
        sink_active = 1'b0;
        out_wr.busy <= 1'b0;
        out_wr.axi_pending <= 1'b0;
      end
      if (sink_done_timer > 0) begin
        sink_done_timer = sink_done_timer - 1;
      end
      if (out_wr.abort) begin
        if (!sink_active) begin
          $display("ERROR: output abort without a request");
          finish_run(0);
        end
        sink_active = 1'b0;
        sink_done_timer = 0;
        out_wr.busy <= 1'b0;
        out_wr.axi_pending <= 1'b0;
      end
    end
  end

  // Results
  always @(posedge clk) begin
    if (!rst_n) begin
      dec.result_ready <= 1'b0;
    end else begin
      dec.result_ready <= ($urandom_range(0, 3) != 0);
      if (dec.result_valid && dec.result_ready) begin
        check_result();
      end
    end
  end

  function automatic void check_result();
    int j;
    int flags;
    int status;
    j = -1;
    for (int i = 0; i < num_jobs; i++) begin
      if (jobs[i].started && !jobs[i].retired && jobs[i].slot == int'(dec.result_ctx)) begin
        j = i;
      end
    end
    if (j < 0) begin
      $display("ERROR: result for context %0d with no job", dec.result_ctx);
      failed++;
      return;
    end
    last_progress   = cycle;
    jobs[j].retired = 1'b1;
    if (jobs[j].c.abort_at != AbortNone) begin
      job_fail(j, "aborted job delivered a result");
    end
    flags = 0;
    flags[FlagCrcPass] = jobs[j].exp_crc_pass;
    flags[FlagIlConflict] = jobs[j].exp_conflict;
    if (jobs[j].c.dma_error) begin
      status = int'(StatusDmaWriteError);
      if (dec.result_detail != PhaseOutputWrite) begin
        job_fail(j, $sformatf("detail %0d", dec.result_detail));
      end
    end else begin
      status = jobs[j].exp_crc_pass ? int'(StatusOk) : int'(StatusCrcFail);
      if (dec.result_detail != 8'h00) begin
        job_fail(j, $sformatf("detail %0d", dec.result_detail));
      end
    end
    if (int'(dec.result_status) != status) begin
      job_fail(j, $sformatf("status %0d, expected %0d", dec.result_status, status));
    end
    if (int'(dec.result_flags) != flags) begin
      job_fail(j, $sformatf("flags %h, expected %h", dec.result_flags, flags));
    end
    if (int'(dec.result_half_iters) != jobs[j].exp_half_iters) begin
      job_fail(j, $sformatf(
               "half-iterations %0d, model %0d", dec.result_half_iters, jobs[j].exp_half_iters));
    end
    if (int'(dec.result_crc_rem) != jobs[j].exp_crc_rem) begin
      job_fail(j, $sformatf("CRC remainder %h, model %h", dec.result_crc_rem, jobs[j].exp_crc_rem));
    end
    if (sink_bytes[j] != (jobs[j].c.k - 24) / 8) begin
      job_fail(j, $sformatf("%0d output bytes", sink_bytes[j]));
    end else begin
      for (int n = 0; n < sink_bytes[j]; n++) begin
        if (out_bytes[j][n] != slot_bytes[jobs[j].slot][n]) begin
          job_fail(
              j, $sformatf(
              "output byte %0d is %h, model %h", n, out_bytes[j][n], slot_bytes[jobs[j].slot][n]));
          break;
        end
      end
    end
    if (jobs[j].num_hi > 2 * jobs[j].c.max_iter) begin
      job_fail(j, $sformatf("%0d half-iterations started", jobs[j].num_hi));
    end
    check_monitor(j);
  endfunction

  // The step monitor saw every read and write, and a saturated case read saturated LLRs and
  // wrote saturated extrinsics, and in the double-binary code also read past the a-priori clip
  function automatic void check_monitor(int j);
    int steps;
    steps = jobs[j].num_hi * jobs[j].c.k / (2 * NumSiso);
    if (step_model[j] == null) begin
      job_fail(j, "no step-level model");
      return;
    end
    if (jobs[j].reads_checked != steps || jobs[j].writes_checked != steps) begin
      job_fail(j, $sformatf(
               "%0d reads and %0d writes checked for %0d",
               jobs[j].reads_checked,
               jobs[j].writes_checked,
               steps
               ));
    end
    if (jobs[j].c.code == int'(CodeDoubleBinary) && jobs[j].c.channel == ChanSaturated) begin
      $display("%s: %0d saturated LLR reads, %0d saturated extrinsics written, %s",
               jobs[j].c.name, jobs[j].saturated_llr, jobs[j].saturated_ext,
               $sformatf("%0d a-priori reads past the clip", jobs[j].clipped_apr));
      if (jobs[j].saturated_llr == 0 || jobs[j].saturated_ext == 0 || jobs[j].clipped_apr == 0)
      begin
        job_fail(j, $sformatf(
                 "%0d saturated LLR reads, %0d saturated extrinsics and %0d clipped a-priori reads",
                 jobs[j].saturated_llr,
                 jobs[j].saturated_ext,
                 jobs[j].clipped_apr
                 ));
      end
    end
    if (jobs[j].c.code == int'(CodeBinary) && jobs[j].c.channel == ChanSaturated) begin
      $display("%s: %0d saturated LLR reads, %0d saturated extrinsics written", jobs[j].c.name,
               jobs[j].saturated_llr, jobs[j].saturated_ext);
      if (jobs[j].saturated_llr == 0 || jobs[j].saturated_ext == 0) begin
        job_fail(j, $sformatf(
                 "%0d saturated LLR reads and %0d saturated extrinsics",
                 jobs[j].saturated_llr,
                 jobs[j].saturated_ext
                 ));
      end
    end
    if (jobs[j].c.export_soft) begin
      if (jobs[j].exports_checked != steps) begin
        job_fail(j, $sformatf("%0d export writes checked for %0d", jobs[j].exports_checked, steps));
      end
      $display("%s: %0d export writes checked, %0d values at +%0d and %0d at -%0d", jobs[j].c.name,
               jobs[j].exports_checked, jobs[j].export_high, LlrMax, jobs[j].export_low, LlrMax);
      if (jobs[j].c.channel == ChanSaturated && (jobs[j].export_high == 0 || jobs[j].export_low == 0))
      begin
        job_fail(j, "the exports did not saturate both ways");
      end
    end
    wk_dpi_dec_close(step_model[j]);
    step_model[j] = null;
  endfunction

  // Main sequence
  initial begin
    long_run = bit'($value$plusargs("long%s", long_text));
    rst_n = 1'b0;
    last_progress = 0;
    decode_job = 0;
    abort_busy = 1'b0;
    dec.start_valid = 1'b0;
    dec.job = '0;
    dec.buf_sel = 1'b0;
    dec.abort_valid = 1'b0;
    dec.abort_ctx = '0;
    for (int n = 0; n < NcbMax; n++) begin
      no_store[n] = 0;
    end
    llr_wr.valid = 1'b0;
    llr_wr.buf_sel = 1'b0;
    llr_wr.stream = '0;
    llr_wr.pair = '0;
    llr_wr.odd = 1'b0;
    llr_wr.data = '0;
    llr_wr.tail_valid = 1'b0;
    llr_wr.tail_index = '0;
    llr_wr.tail_data = '0;
    tbl.commit_valid = 1'b0;
    tbl.commit_bank = 1'b0;
    tbl.commit_index = '0;
    tbl.commit_entry = '0;
    tbl.rb_index = '0;
    tbl.rb_bank = 1'b0;
    tbl.lk_valid = 1'b0;
    tbl.lk_bank = 1'b0;
    tbl.lk_index = '0;

    build_cases();
    num_jobs = cases.size();
    if (num_jobs > MaxJobs) begin
      $fatal(1, "too many cases");
    end
    for (int j = 0; j < num_jobs; j++) begin
      jobs[j] = '{default: 0, c: cases[j], why: ""};
      jobs[j].slot = j % NumSlots;
      jobs[j].buf_sel = j % 2;
      if (cases[j].hold_drain && (j + 1 == num_jobs || cases[j+1].early_term)) begin
        $fatal(1, "a hold case needs a next job without early termination");
      end
      jobs[j].pass_behind_hold = (j > 0) && cases[j-1].hold_drain;
      sink_bytes[j] = 0;
    end
    $display("tb_deccore: NumSiso=%0d, %0d cases%s", NumSiso, num_jobs,
             long_run ? " (long run)" : "");

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    for (int j = 0; j < num_jobs; j++) begin
      run_job(j);
    end
    for (int j = 0; j < num_jobs; j++) begin
      while (!jobs[j].retired) begin
        @(posedge clk);
      end
    end
    repeat (20) @(posedge clk);
    finish_run(0);
  end
endmodule

// One radix-4 decoder (window) of the array. Step pairs, or couples of the double-binary
// code, arrive in descending order inside a sub-window and run the backward recursion at
// once, while their inputs and the beta after each go into a two-half reversal buffer. One
// sub-window later the forward recursion reads them back in ascending order for the outputs.
module wk_siso
  import wk_pkg::*;
  import wk_siso_pkg::*;
(
    input logic clk,
    input logic adv,
    input logic double_binary,
    input logic log_map,
    input logic export_soft,

    // Step pair or couple as read
    input logic rd_data_valid,
    input logic [1:0][LlrWidth-1:0] rd_sys,
    input logic [1:0][LlrWidth-1:0] rd_par,
    input logic [1:0][ExtWidth-1:0] rd_apr,
    input logic [ExtWidth-1:0] rd_apr11,
    input logic [1:0] rd_oth,

    // Backward recursion
    input logic bwd_valid,
    input logic bwd_first,
    input logic [OffsetWidth:0] rev_waddr,
    input metric_vec_t beta_start,
    output metric_vec_t beta_end,

    // Forward recursion
    input logic rev_re,
    input logic [OffsetWidth:0] rev_raddr,
    input logic fwd_valid,
    input logic fwd_first,
    input metric_vec_t alpha_start,
    output metric_vec_t alpha_end,

    // Output of a step pair or couple
    output logic [1:0][ExtWidth-1:0] wr_ext,
    output logic [ExtWidth-1:0] wr_ext11,
    output logic [1:0] wr_dec,
    output logic [1:0] wr_oth,
    output logic [1:0][LlrWidth-1:0] exp_sys,
    output logic [1:0][LlrWidth-1:0] exp_par
);
  localparam int RevWidth = $bits(rev_entry_t);
  localparam int ScaleWidth = ExtWidth + 2;
  localparam int ClipMagnitude = (4 * DbAprClip + 4) / 3;
  localparam int ClipMagnitudeLogMap = (4 * DbAprClipLogMap + 4) / 3;

  // G(11) - G(00) of a couple reaches DbAprClip + 2 * LlrMax and must fit a step value
  if (DbAprClip + 2 * LlrMax >= 2 ** (StepWidth - 1)) begin : g_clip_range
    $error("DbAprClip %0d leaves G(11) - G(00) outside the step width", DbAprClip);
  end

  if (DbAprClipLogMap + 2 * LlrMax >= 2 ** (StepWidth - 1)) begin : g_clip_range_log_map
    $error("DbAprClipLogMap %0d leaves G(11) - G(00) outside the step width", DbAprClipLogMap);
  end

  // A-priori scaling, La = sign(e) * floor((3|e| + 2) / 4)
  function automatic logic [StepWidth-1:0] scale_apr(logic [ExtWidth-1:0] stored);
    logic [  ExtWidth-1:0] magnitude;
    logic [ScaleWidth-1:0] rounded;
    logic [ StepWidth-1:0] scaled;
    magnitude = stored[ExtWidth-1] ? ~stored + 1'b1 : stored;
    rounded = ScaleWidth'(magnitude) + ScaleWidth'({magnitude, 1'b0}) + ScaleWidth'(2'd2);
    scaled = StepWidth'(rounded >> 2);
    return stored[ExtWidth-1] ? ~scaled + 1'b1 : scaled;
  endfunction

  // Symbol a-priori value, clip(scale(e), DbAprClip), or DbAprClipLogMap in log-MAP mode.
  // The clip is decided on |e|, beside the scaling adder.
  function automatic logic [StepWidth-1:0] clip_apr(logic [ExtWidth-1:0] stored,
                                                    logic log_map_clip);
    logic [ExtWidth-1:0] magnitude;
    logic [ScaleWidth-1:0] rounded;
    logic [StepWidth-1:0] scaled;
    logic clipped;
    magnitude = stored[ExtWidth-1] ? ~stored + 1'b1 : stored;
    rounded = ScaleWidth'(magnitude) + ScaleWidth'({magnitude, 1'b0}) + ScaleWidth'(2'd2);
    clipped = log_map_clip ? (magnitude >= ExtWidth'(ClipMagnitudeLogMap)) :
        (magnitude >= ExtWidth'(ClipMagnitude));
    if (clipped) begin
      scaled = log_map_clip ? StepWidth'(DbAprClipLogMap) : StepWidth'(DbAprClip);
    end else begin
      scaled = StepWidth'(rounded >> 2);
    end
    return stored[ExtWidth-1] ? ~scaled + 1'b1 : scaled;
  endfunction

  function automatic logic [StepWidth-1:0] extend_llr(logic [LlrWidth-1:0] llr);
    return {{(StepWidth - LlrWidth) {llr[LlrWidth-1]}}, llr};
  endfunction

  // Input register
  logic [1:0][LlrWidth-1:0] sys_q;
  logic [1:0][LlrWidth-1:0] par_q1;
  logic [1:0][ExtWidth-1:0] apr_q;
  logic [ExtWidth-1:0] apr11_q;
  logic [1:0] oth_q1;

  always_ff @(posedge clk) begin
    if (adv && rd_data_valid) begin
      sys_q   <= rd_sys;
      par_q1  <= rd_par;
      apr_q   <= rd_apr;
      apr11_q <= rd_apr11;
      oth_q1  <= rd_oth;
    end
  end

  // Systematic plus scaled a-priori of each step, or G(xy) of a couple, where rd_apr[0]
  // holds the value of 10 and rd_apr[1] that of 01
  sym_vec_t sym_in;
  sym_vec_t sym_q2;
  logic [1:0][LlrWidth-1:0] sys_q2;
  logic [1:0][LlrWidth-1:0] par_q2;
  logic [1:0] oth_q2;

  always_comb begin
    if (double_binary) begin
      sym_in[0] = extend_llr(sys_q[0]) + extend_llr(sys_q[1]);
      sym_in[1] = extend_llr(sys_q[0]) + clip_apr(apr_q[1], log_map);
      sym_in[2] = extend_llr(sys_q[1]) + clip_apr(apr_q[0], log_map);
      sym_in[3] = clip_apr(apr11_q, log_map);
    end else begin
      for (int e = 0; e < 2; e++) begin
        sym_in[e] = extend_llr(sys_q[e]) + scale_apr(apr_q[e]);
      end
      sym_in[3:2] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      sym_q2 <= sym_in;
      sys_q2 <= sys_q;
      par_q2 <= par_q1;
      oth_q2 <= oth_q1;
    end
  end

  // Backward branch metrics
  trans_vec_t bwd_trans;
  trans_vec_t bwd_trans_q;
  sym_vec_t sym_q3;
  logic [1:0][LlrWidth-1:0] sys_q3;
  logic [1:0][LlrWidth-1:0] par_q3;
  logic [1:0] oth_q3;

  wk_siso_branch u_bwd_branch (
      .double_binary(double_binary),
      .sym          (sym_q2),
      .par          (par_q2),
      .trans        (bwd_trans)
  );

  always_ff @(posedge clk) begin
    if (adv) begin
      bwd_trans_q <= bwd_trans;
      sym_q3 <= sym_q2;
      sys_q3 <= sys_q2;
      par_q3 <= par_q2;
      oth_q3 <= oth_q2;
    end
  end

  // Backward recursion. The first step takes the start metrics whole.
  metric_vec_t beta_q;
  metric_vec_t beta_in;
  metric_vec_t beta_next;
  metric_vec_t beta_sum;
  metric_vec_t beta_full;
  corr_vec_t   beta_corr_q;
  corr_vec_t   beta_corr_in;
  corr_vec_t   beta_corr_next;

  assign beta_in = bwd_first ? beta_start : beta_q;
  assign beta_corr_in = bwd_first ? '0 : beta_corr_q;

  wk_siso_acs4 #(
      .Forward(1'b0)
  ) u_bwd_acs (
      .log_map   (log_map),
      .metric_in (beta_in),
      .corr_in   (beta_corr_in),
      .branch    (bwd_trans_q),
      .metric_out(beta_next),
      .corr_out  (beta_corr_next)
  );

  always_ff @(posedge clk) begin
    if (adv && bwd_valid) begin
      beta_q <= beta_next;
      beta_corr_q <= beta_corr_next;
    end
  end

  // Corrected beta, outside the loop
  always_comb begin
    for (int state = 0; state < NumStates; state++) begin
      beta_sum[state] = beta_q[state] + metric_t'(beta_corr_q[state]);
    end
  end

  assign beta_full = bwd_first ? beta_start : beta_sum;
  assign beta_end  = beta_sum;

  // Reversal buffer, one half per sub-window parity in the top address bit. The
  // backward pass writes one half while the forward pass reads the other.
  rev_entry_t rev_wdata;
  rev_entry_t rev_rdata;

  assign rev_wdata.beta = beta_full;
  assign rev_wdata.sym  = sym_q3;
  assign rev_wdata.sys  = sys_q3;
  assign rev_wdata.par  = par_q3;
  assign rev_wdata.oth  = oth_q3;

  wk_ram_1r1w #(
      .Width(RevWidth),
      .Depth(2 * RevDepth)
  ) u_rev (
      .clk  (clk),
      .we   (adv && bwd_valid),
      .waddr(rev_waddr),
      .wdata(rev_wdata),
      .re   (adv && rev_re),
      .raddr(rev_raddr),
      .rdata(rev_rdata)
  );

  // Forward branch metrics
  trans_vec_t fwd_trans;
  trans_vec_t fwd_trans_q;
  metric_vec_t fwd_beta_q;
  sym_vec_t fwd_sym_q;
  logic [1:0][LlrWidth-1:0] fwd_sys_q;
  logic [1:0][LlrWidth-1:0] fwd_par_q;
  logic [1:0] fwd_oth_q;

  wk_siso_branch u_fwd_branch (
      .double_binary(double_binary),
      .sym          (rev_rdata.sym),
      .par          (rev_rdata.par),
      .trans        (fwd_trans)
  );

  always_ff @(posedge clk) begin
    if (adv) begin
      fwd_trans_q <= fwd_trans;
      fwd_beta_q  <= rev_rdata.beta;
      fwd_sym_q   <= rev_rdata.sym;
      fwd_sys_q   <= rev_rdata.sys;
      fwd_par_q   <= rev_rdata.par;
      fwd_oth_q   <= rev_rdata.oth;
    end
  end

  // Forward recursion
  metric_vec_t alpha_q;
  metric_vec_t alpha_in;
  metric_vec_t alpha_next;
  metric_vec_t alpha_sum;
  metric_vec_t alpha_full;
  corr_vec_t   alpha_corr_q;
  corr_vec_t   alpha_corr_in;
  corr_vec_t   alpha_corr_next;

  assign alpha_in = fwd_first ? alpha_start : alpha_q;
  assign alpha_corr_in = fwd_first ? '0 : alpha_corr_q;

  wk_siso_acs4 #(
      .Forward(1'b1)
  ) u_fwd_acs (
      .log_map   (log_map),
      .metric_in (alpha_in),
      .corr_in   (alpha_corr_in),
      .branch    (fwd_trans_q),
      .metric_out(alpha_next),
      .corr_out  (alpha_corr_next)
  );

  always_ff @(posedge clk) begin
    if (adv && fwd_valid) begin
      alpha_q <= alpha_next;
      alpha_corr_q <= alpha_corr_next;
    end
  end

  // Corrected alpha. The segment-end alpha is this sum in the cycle after the last step,
  // which keeps the adder out of the loop's cycle.
  always_comb begin
    for (int state = 0; state < NumStates; state++) begin
      alpha_sum[state] = alpha_q[state] + metric_t'(alpha_corr_q[state]);
    end
  end

  assign alpha_full = fwd_first ? alpha_start : alpha_sum;
  assign alpha_end  = alpha_sum;

  // Output unit
  wk_siso_llr u_llr (
      .clk          (clk),
      .adv          (adv),
      .double_binary(double_binary),
      .log_map      (log_map),
      .export_soft  (export_soft),
      .alpha        (alpha_full),
      .beta         (fwd_beta_q),
      .branch       (fwd_trans_q),
      .sym          (fwd_sym_q),
      .oth_in       (fwd_oth_q),
      .sys_in       (fwd_sys_q),
      .par_in       (fwd_par_q),
      .ext          (wr_ext),
      .ext11        (wr_ext11),
      .dec          (wr_dec),
      .oth          (wr_oth),
      .exp_sys      (exp_sys),
      .exp_par      (exp_par)
  );

endmodule

// One radix-4 max-log-MAP decoder (window) of the array.
// Step pairs arrive in descending order inside a sub-window and run the
// backward recursion at once, while their inputs and the beta after each pair
// go into a two-half reversal buffer. One sub-window later the forward
// recursion reads them back in ascending order and feeds the output unit.
// The array sequences both passes, and this module holds only the datapath.
module wk_siso
  import wk_pkg::*;
  import wk_siso_pkg::*;
(
    input logic clk,
    input logic adv,

    // Step pair as read
    input logic rd_data_valid,
    input logic [1:0][LlrWidth-1:0] rd_sys,
    input logic [1:0][LlrWidth-1:0] rd_par,
    input logic [1:0][ExtWidth-1:0] rd_apr,
    input logic [1:0] rd_oth,

    // Backward recursion
    input logic bwd_valid,
    input logic bwd_first,
    input logic [PairOffsetWidth:0] rev_waddr,
    input metric_vec_t beta_start,
    output metric_vec_t beta_end,

    // Forward recursion
    input logic rev_re,
    input logic [PairOffsetWidth:0] rev_raddr,
    input logic fwd_valid,
    input logic fwd_first,
    input metric_vec_t alpha_start,
    output metric_vec_t alpha_end,

    // Output of a step pair
    output logic [1:0][ExtWidth-1:0] wr_ext,
    output logic [1:0] wr_dec,
    output logic [1:0] wr_oth
);
  localparam int RevWidth = $bits(rev_entry_t);
  localparam int ScaleWidth = ExtWidth + 2;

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

  // Input register
  logic [1:0][LlrWidth-1:0] sys_q;
  logic [1:0][LlrWidth-1:0] par_q1;
  logic [1:0][ExtWidth-1:0] apr_q;
  logic [1:0] oth_q1;

  always_ff @(posedge clk) begin
    if (adv && rd_data_valid) begin
      sys_q  <= rd_sys;
      par_q1 <= rd_par;
      apr_q  <= rd_apr;
      oth_q1 <= rd_oth;
    end
  end

  // Systematic plus scaled a-priori
  logic [1:0][StepWidth-1:0] sys_apr_q2;
  logic [1:0][LlrWidth-1:0] par_q2;
  logic [1:0] oth_q2;

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int e = 0; e < 2; e++) begin
        sys_apr_q2[e] <= {{(StepWidth - LlrWidth) {sys_q[e][LlrWidth-1]}}, sys_q[e]} +
            scale_apr(apr_q[e]);
      end
      par_q2 <= par_q1;
      oth_q2 <= oth_q1;
    end
  end

  // Backward branch metrics
  branch_vec_t bwd_branch_q;
  logic [1:0][StepWidth-1:0] sys_apr_q3;
  logic [1:0][LlrWidth-1:0] par_q3;
  logic [1:0] oth_q3;

  always_ff @(posedge clk) begin
    if (adv) begin
      bwd_branch_q <= branch_metrics(sys_apr_q2, par_q2);
      sys_apr_q3 <= sys_apr_q2;
      par_q3 <= par_q2;
      oth_q3 <= oth_q2;
    end
  end

  // Backward recursion
  metric_vec_t beta_q;
  metric_vec_t beta_in;
  metric_vec_t beta_next;

  assign beta_in = bwd_first ? beta_start : beta_q;

  wk_siso_acs4 #(
      .Forward(1'b0)
  ) u_bwd_acs (
      .metric_in (beta_in),
      .branch    (bwd_branch_q),
      .metric_out(beta_next)
  );

  always_ff @(posedge clk) begin
    if (adv && bwd_valid) begin
      beta_q <= beta_next;
    end
  end

  assign beta_end = beta_q;

  // Reversal buffer, one single-port half per sub-window parity. The
  // backward pass writes one half while the forward pass reads the other.
  rev_entry_t rev_wdata;
  rev_entry_t rev_rdata;
  logic [1:0][RevWidth-1:0] rev_rdata_raw;
  logic rev_rd_half_q;

  assign rev_wdata.beta = beta_in;
  assign rev_wdata.sys_apr = sys_apr_q3;
  assign rev_wdata.par = par_q3;
  assign rev_wdata.oth = oth_q3;

  for (genvar half = 0; half < 2; half++) begin : g_rev
    logic write;
    logic read;

    assign write = bwd_valid && (rev_waddr[PairOffsetWidth] == half[0]);
    assign read  = rev_re && (rev_raddr[PairOffsetWidth] == half[0]);

    wk_ram_1p #(
        .Width(RevWidth),
        .Depth(SubWindowPairs)
    ) u_rev (
        .clk  (clk),
        .en   (adv && (write || read)),
        .we   (write),
        .addr (write ? rev_waddr[PairOffsetWidth-1:0] : rev_raddr[PairOffsetWidth-1:0]),
        .wdata(rev_wdata),
        .rdata(rev_rdata_raw[half])
    );
  end

  always_ff @(posedge clk) begin
    if (adv && rev_re) begin
      rev_rd_half_q <= rev_raddr[PairOffsetWidth];
    end
  end

  assign rev_rdata = rev_entry_t'(rev_rdata_raw[rev_rd_half_q]);

  // Forward branch metrics
  branch_vec_t fwd_branch_q;
  metric_vec_t fwd_beta_q;
  logic [1:0][StepWidth-1:0] fwd_sys_apr_q;
  logic [1:0] fwd_oth_q;

  always_ff @(posedge clk) begin
    if (adv) begin
      fwd_branch_q <= branch_metrics(rev_rdata.sys_apr, rev_rdata.par);
      fwd_beta_q <= rev_rdata.beta;
      fwd_sys_apr_q <= rev_rdata.sys_apr;
      fwd_oth_q <= rev_rdata.oth;
    end
  end

  // Forward recursion
  metric_vec_t alpha_q;
  metric_vec_t alpha_in;
  metric_vec_t alpha_next;

  assign alpha_in = fwd_first ? alpha_start : alpha_q;

  wk_siso_acs4 #(
      .Forward(1'b1)
  ) u_fwd_acs (
      .metric_in (alpha_in),
      .branch    (fwd_branch_q),
      .metric_out(alpha_next)
  );

  always_ff @(posedge clk) begin
    if (adv && fwd_valid) begin
      alpha_q <= alpha_next;
    end
  end

  assign alpha_end = alpha_next;

  // Output unit
  wk_siso_llr u_llr (
      .clk    (clk),
      .adv    (adv),
      .alpha  (alpha_in),
      .beta   (fwd_beta_q),
      .branch (fwd_branch_q),
      .sys_apr(fwd_sys_apr_q),
      .oth_in (fwd_oth_q),
      .ext    (wr_ext),
      .dec    (wr_dec),
      .oth    (wr_oth)
  );

endmodule

// Segment-end alpha of one decoder: it changes only in the cycle after a forward step
module wk_siso_alpha_prop
  import wk_pkg::*;
  import wk_siso_pkg::*;
(
    input logic clk,
    input logic adv,
    input logic double_binary,
    input logic log_map,
    input logic export_soft,
    input logic rd_data_valid,
    input logic [1:0][LlrWidth-1:0] rd_sys,
    input logic [1:0][LlrWidth-1:0] rd_par,
    input logic [1:0][ExtWidth-1:0] rd_apr,
    input logic [ExtWidth-1:0] rd_apr11,
    input logic [1:0] rd_oth,
    input logic bwd_valid,
    input logic bwd_first,
    input logic [OffsetWidth:0] rev_waddr,
    input metric_vec_t beta_start,
    input logic rev_re,
    input logic [OffsetWidth:0] rev_raddr,
    input logic fwd_valid,
    input logic fwd_first,
    input metric_vec_t alpha_start
);
  metric_vec_t alpha_end;

  wk_siso u_siso (
      .clk          (clk),
      .adv          (adv),
      .double_binary(double_binary),
      .log_map      (log_map),
      .export_soft  (export_soft),
      .rd_data_valid(rd_data_valid),
      .rd_sys       (rd_sys),
      .rd_par       (rd_par),
      .rd_apr       (rd_apr),
      .rd_apr11     (rd_apr11),
      .rd_oth       (rd_oth),
      .bwd_valid    (bwd_valid),
      .bwd_first    (bwd_first),
      .rev_waddr    (rev_waddr),
      .beta_start   (beta_start),
      .beta_end     (),
      .rev_re       (rev_re),
      .rev_raddr    (rev_raddr),
      .fwd_valid    (fwd_valid),
      .fwd_first    (fwd_first),
      .alpha_start  (alpha_start),
      .alpha_end    (alpha_end),
      .wr_ext       (),
      .wr_ext11     (),
      .wr_dec       (),
      .wr_oth       (),
      .exp_sys      (),
      .exp_par      ()
  );

  logic init = 1'b1;
  logic quiet_q;
  metric_vec_t alpha_end_q;

  always_ff @(posedge clk) begin
    init <= 1'b0;
    quiet_q <= !(adv && fwd_valid);
    alpha_end_q <= alpha_end;
  end

  always_comb begin
    if (!init && quiet_q) begin
      assert (alpha_end == alpha_end_q);
    end
  end
endmodule

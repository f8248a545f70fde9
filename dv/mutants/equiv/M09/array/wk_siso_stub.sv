// Decoder of the array part: every output free, except that the segment-end alpha holds in
// every cycle after one without a forward step. The part siso_alpha proves that of the real
// decoder for every input sequence, so every behaviour of the real decoder is one of the stub's.
module wk_siso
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
    output metric_vec_t beta_end,
    input logic rev_re,
    input logic [OffsetWidth:0] rev_raddr,
    input logic fwd_valid,
    input logic fwd_first,
    input metric_vec_t alpha_start,
    output metric_vec_t alpha_end,
    output logic [1:0][ExtWidth-1:0] wr_ext,
    output logic [ExtWidth-1:0] wr_ext11,
    output logic [1:0] wr_dec,
    output logic [1:0] wr_oth,
    output logic [1:0][LlrWidth-1:0] exp_sys,
    output logic [1:0][LlrWidth-1:0] exp_par
);
  (* anyseq *) metric_vec_t fresh_beta;
  (* anyseq *) metric_vec_t fresh_alpha;
  (* anyseq *) logic [1:0][ExtWidth-1:0] fresh_ext;
  (* anyseq *) logic [ExtWidth-1:0] fresh_ext11;
  (* anyseq *) logic [1:0] fresh_dec;
  (* anyseq *) logic [1:0] fresh_oth;
  (* anyseq *) logic [1:0][LlrWidth-1:0] fresh_exp_sys;
  (* anyseq *) logic [1:0][LlrWidth-1:0] fresh_exp_par;

  assign beta_end = fresh_beta;
  assign wr_ext = fresh_ext;
  assign wr_ext11 = fresh_ext11;
  assign wr_dec = fresh_dec;
  assign wr_oth = fresh_oth;
  assign exp_sys = fresh_exp_sys;
  assign exp_par = fresh_exp_par;

  logic stepped_q;
  metric_vec_t alpha_end_q;

  always_ff @(posedge clk) begin
    stepped_q <= adv && fwd_valid;
    alpha_end_q <= alpha_end;
  end

  assign alpha_end = stepped_q ? fresh_alpha : alpha_end_q;
endmodule

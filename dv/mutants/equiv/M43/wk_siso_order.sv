// SISO datapath with the package's relabelling constants brought out as ports
module wk_siso_order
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
    output logic [1:0][LlrWidth-1:0] exp_par,

    // The array checks only the order's sign, at elaboration
    output logic [31:0] order,
    output db_slots_t slot_state
);
  wk_siso u_siso (.*);

  assign order = 32'(DbOrder);
  assign slot_state = DbSlotState;
endmodule

// Global register page with its table interface brought out as plain ports
module wk_regs_global_ports
  import wk_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            wr_sel,
    input  logic      [                7:0] wr_offset,
    input  logic      [AxiLiteDataWidth-1:0] wr_data,
    input  logic      [AxiLiteDataWidth-1:0] wr_mask,
    input  logic      [                7:0] rd_offset,
    output logic      [AxiLiteDataWidth-1:0] rd_data,
    output logic                            rd_hold,
    input  logic                            idle,
    input  logic      [    AbandonWidth-1:0] wr_abandoned,
    output cfg_t                            cfg,

    output logic                            tbl_commit_valid,
    output logic                            tbl_commit_bank,
    output logic      [ TableIndexWidth-1:0] tbl_commit_index,
    output il_entry_t                       tbl_commit_entry,
    input  logic                            tbl_commit_busy,
    output logic      [ TableIndexWidth-1:0] tbl_rb_index,
    output logic                            tbl_rb_bank,
    input  il_entry_t                       tbl_rb_entry,
    input  logic                            tbl_rb_ok,
    input  logic                            tbl_rb_cf
);
  wk_tbl_if tbl ();

  wk_regs_global u_global (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_sel      (wr_sel),
      .wr_offset   (wr_offset),
      .wr_data     (wr_data),
      .wr_mask     (wr_mask),
      .rd_offset   (rd_offset),
      .rd_data     (rd_data),
      .rd_hold     (rd_hold),
      .idle        (idle),
      .wr_abandoned(wr_abandoned),
      .cfg         (cfg),
      .tbl         (tbl.regs)
  );

  assign tbl_commit_valid = tbl.commit_valid;
  assign tbl_commit_bank = tbl.commit_bank;
  assign tbl_commit_index = tbl.commit_index;
  assign tbl_commit_entry = tbl.commit_entry;
  assign tbl_rb_index = tbl.rb_index;
  assign tbl_rb_bank = tbl.rb_bank;
  assign tbl.commit_busy = tbl_commit_busy;
  assign tbl.rb_entry = tbl_rb_entry;
  assign tbl.rb_ok = tbl_rb_ok;
  assign tbl.rb_cf = tbl_rb_cf;
endmodule

// Table of the miter: one free answer that both copies see. The table's ports are the
// address generator's own table ports, and nothing else in it reads them.
module wk_il_table
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    wk_tbl_if.agen tbl
);
  assign tbl.commit_busy = wk_il_agen_miter.table_answer.commit_busy;
  assign tbl.rb_entry = wk_il_agen_miter.table_answer.rb_entry;
  assign tbl.rb_ok = wk_il_agen_miter.table_answer.rb_ok;
  assign tbl.rb_cf = wk_il_agen_miter.table_answer.rb_cf;
  assign tbl.lk_done = wk_il_agen_miter.table_answer.lk_done;
  assign tbl.lk_entry = wk_il_agen_miter.table_answer.lk_entry;
  assign tbl.lk_ok = wk_il_agen_miter.table_answer.lk_ok;
  assign tbl.lk_cf = wk_il_agen_miter.table_answer.lk_cf;
endmodule

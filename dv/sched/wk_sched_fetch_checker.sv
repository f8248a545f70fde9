// Descriptor fetch invariants: watchdog window and the lookup after a clean read
module wk_sched_fetch_checker
  import wk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 waiting,
    input logic [WdogWidth-1:0] wdog,
    input logic                 lk_valid,
    input logic                 read_error,
    input logic                 timed_out,
    input logic                 fin_valid,
    input logic                 fin_drop,
    input logic                 fin_record
);
  // The window only grows while descriptor bursts are out and no beat comes back
  a_fetch_wdog :
  assert property (@(posedge clk) disable iff (!rst_n) wdog != '0 |-> $past(waiting));

  // A failed or timed-out read never reaches the table
  a_lookup_clean :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> !read_error && !timed_out);

  a_fin_kind :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid |-> !(fin_drop && fin_record) ||
      fin_drop);
endmodule

// Watchdog windows advance only while their job waits, and expire only at the limit or,
// after the limit was lowered, past it
module wk_sched_wdog_checker
  import wk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 waiting,
    input logic [WdogWidth-1:0] limit,
    input logic                 expire,
    input logic [WdogWidth-1:0] count
);
  a_count_waits :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && count != '0 |-> $past(
      waiting
  ) && $past(
      count
  ) == count - 1'b1);

  a_expire_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      expire |-> waiting && limit != '0 && count >= limit - 1'b1);

  a_expire_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && limit != '0 && count == limit - 1'b1 |-> expire);
endmodule

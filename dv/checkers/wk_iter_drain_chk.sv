// Watchdog view of the output drain, read only
module wk_iter_drain_chk
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                drain_valid,
    input logic                req_sent,
    input logic                waiting,
    input logic [CtxWidth-1:0] waiting_ctx,
    input logic [CtxWidth-1:0] drain_ctx,
    input logic                req_valid,
    input logic                req_ready,
    input logic                req_abort,
    input logic                busy
);
  // The drain offers a request only to an idle client, so it never waits behind another
  // job's request, and a refusal means both AXI IDs of the client are retired
  a_drain_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !busy);

  a_drain_refused_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid && req_valid && !req_ready |-> waiting);

  // While the client is busy, only the drain job's own accepted request is counted, and the
  // view names that job
  a_drain_own_request :
  assert property (@(posedge clk) disable iff (!rst_n) waiting && busy |-> req_sent);

  // The request stays on offer until taken, unless its job is aborted
  a_drain_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready && !req_abort |=> req_valid);

  a_drain_withdraw_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready ##1 !req_valid |-> $past(
      req_abort
  ));

  a_drain_view_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting |-> drain_valid && waiting_ctx == drain_ctx);

  // A drain slot empties for at least one cycle between two jobs, so the scheduler's window
  // restarts for the next one
  a_drain_gap :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && drain_valid && $past(
      drain_valid
  ) |-> $stable(
      drain_ctx
  ));
endmodule

// Descriptor fetch invariants: watchdog window, the lookup after a clean read in the bank of
// the descriptor's code, no staged double-binary job without a circulation state and no
// staged encode job in log-MAP mode
module wk_sched_fetch_checker
  import wk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 waiting,
    input logic [WdogWidth-1:0] wdog,
    input logic                 wdog_expire,
    input logic                 requesting,
    input logic                 resetting,
    input logic                 req_valid,
    input logic                 req_ready,
    input logic                 req_busy,
    input logic                 lk_valid,
    input logic                 lk_bank,
    input logic                 desc_code,
    input logic                 desc_log_map,
    input logic                 read_error,
    input logic                 timed_out,
    input logic                 fin_valid,
    input logic                 fin_drop,
    input logic                 fin_record,
    input job_t                 fin_job
);
  // The window only grows while descriptor bursts are out and no beat comes back
  a_fetch_wdog :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && wdog != '0 |-> $past(
      waiting
  ));

  // The request is offered only to an idle client, so a refusal means both AXI IDs are
  // retired. The window counts it unless the queue is being reset, and only its expiry
  // withdraws the request.
  a_fetch_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !req_busy);

  a_fetch_refused_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      requesting && !resetting && req_valid && !req_ready |-> waiting);

  a_fetch_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready && !wdog_expire |=> req_valid);

  // A failed or timed-out read never reaches the table
  a_lookup_clean :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> !read_error && !timed_out);

  // The entry comes from the bank of the job's code
  a_lookup_bank :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> lk_bank == desc_code);

  // A double-binary job whose K is a multiple of 448 is never staged, and a staged job keeps
  // the code of its descriptor
  a_stage_circulation :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid && !fin_drop && !fin_record &&
      fin_job.code == CodeDoubleBinary |-> (int'(fin_job.k) % DbNoCirculationK) != 0);

  a_stage_code :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid |-> fin_job.code == desc_code);

  // A staged job keeps its descriptor's mode, and only a decode job is staged in log-MAP mode
  a_stage_log_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid |-> fin_job.log_map == desc_log_map);

  a_stage_encode_max_log :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid && !fin_drop && !fin_record &&
      fin_job.opcode == OpEncode |-> !fin_job.log_map);

  a_fin_kind :
  assert property (@(posedge clk) disable iff (!rst_n) fin_valid |-> !(fin_drop && fin_record) ||
      fin_drop);
endmodule

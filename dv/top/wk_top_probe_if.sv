// Read-only view of internal state for tests that time an abort by the design's own state
interface wk_top_probe_if
  import wk_pkg::*;
(
    input logic clk
);
  logic rst_n;
  logic [NumQueues-1:0] qreset_req;

  // Scheduler contexts and handshakes
  logic [NumCtx-1:0][3:0] ctx_state;
  logic [NumCtx-1:0][QueueWidth-1:0] ctx_qid;
  logic [NumCtx-1:0] ctx_flush;
  logic load_start_valid;
  logic load_start_ready;
  logic load_done;
  logic dec_start_valid;
  logic [CtxWidth-1:0] dec_start_ctx;
  logic dec_start_ready;
  logic dec_released;
  logic wb_start_valid;
  logic wb_start_ready;
  logic wb_wdog_hit;
  logic [3:0] wb_ctx_state;
  logic [CtxWidth-1:0] wb_ctx;
  logic [NumCtx-1:0] ctx_abort_dec;
  logic dec_result_valid;
  logic [CtxWidth-1:0] dec_result_ctx;
  logic out_busy;
  logic out_pending;

  // Descriptor fetch
  logic [3:0] fetch_state;
  logic [QueueWidth-1:0] fetch_qid;
  logic desc_req_ready;
  logic desc_beat;
  logic desc_last;

  // Record read and rate recovery
  logic [2:0] rd_state;
  logic rd_abort;
  logic rec_req_ready;
  logic rec_beat;
  logic rec_last;
  logic [3:0] rr_state;
  logic rr_abort_seen;
  logic llr_beat;

  // Write-back
  logic [3:0] wb_state;
  logic wb_stopping;
  logic wb_ro_valid;
  logic wb_ro_ready;
  logic wb_ro_accepted;
  logic wb_req_valid;
  logic wb_req_ready;
endinterface

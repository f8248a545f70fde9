// Scheduler to encoder: up to two encode jobs in flight, each result offered as its job ends
interface wk_enc_if;
  import wk_pkg::*;

  localparam int NumSlots = 2;

  logic start_valid;
  logic start_ready;
  job_t job;

  logic result_valid;
  logic result_ready;
  logic [CtxWidth-1:0] result_ctx;
  status_e result_status;
  logic [7:0] result_detail;

  logic abort_valid;
  logic [CtxWidth-1:0] abort_ctx;
  logic abort_done;

  // Jobs held by the encoder, one per payload buffer
  logic [NumSlots-1:0] slot_busy;
  logic [NumSlots-1:0][CtxWidth-1:0] slot_ctx;
  logic [NumSlots-1:0] slot_waiting;
  phase_e [NumSlots-1:0] slot_phase;

  modport sched(
      output start_valid,
      input start_ready,
      output job,
      input result_valid,
      output result_ready,
      input result_ctx,
      input result_status,
      input result_detail,
      output abort_valid,
      output abort_ctx,
      input abort_done,
      input slot_busy,
      input slot_ctx,
      input slot_waiting,
      input slot_phase
  );

  modport unit(
      input start_valid,
      output start_ready,
      input job,
      output result_valid,
      input result_ready,
      output result_ctx,
      output result_status,
      output result_detail,
      input abort_valid,
      input abort_ctx,
      output abort_done,
      output slot_busy,
      output slot_ctx,
      output slot_waiting,
      output slot_phase
  );
endinterface

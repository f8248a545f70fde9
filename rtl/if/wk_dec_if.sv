// Scheduler to iteration control: run one decode and deliver its result
interface wk_dec_if;
  import wk_pkg::*;

  logic start_valid;
  logic start_ready;
  job_t job;
  logic buf_sel;

  logic released;
  logic [CtxWidth-1:0] released_ctx;
  logic released_crc_pass;
  logic [HalfIterWidth-1:0] released_half_iters;
  logic [23:0] released_crc_rem;

  logic result_valid;
  logic result_ready;
  logic [CtxWidth-1:0] result_ctx;
  status_e result_status;
  logic [7:0] result_flags;
  logic [7:0] result_detail;
  logic [HalfIterWidth-1:0] result_half_iters;
  logic [23:0] result_crc_rem;

  logic abort_valid;
  logic [CtxWidth-1:0] abort_ctx;
  logic abort_done;

  logic busy;
  logic waiting;
  logic [CtxWidth-1:0] waiting_ctx;

  modport sched(
      output start_valid,
      input start_ready,
      output job,
      output buf_sel,
      input released,
      input released_ctx,
      input released_crc_pass,
      input released_half_iters,
      input released_crc_rem,
      input result_valid,
      output result_ready,
      input result_ctx,
      input result_status,
      input result_flags,
      input result_detail,
      input result_half_iters,
      input result_crc_rem,
      output abort_valid,
      output abort_ctx,
      input abort_done,
      input busy,
      input waiting,
      input waiting_ctx
  );

  modport unit(
      input start_valid,
      output start_ready,
      input job,
      input buf_sel,
      output released,
      output released_ctx,
      output released_crc_pass,
      output released_half_iters,
      output released_crc_rem,
      output result_valid,
      input result_ready,
      output result_ctx,
      output result_status,
      output result_flags,
      output result_detail,
      output result_half_iters,
      output result_crc_rem,
      input abort_valid,
      input abort_ctx,
      output abort_done,
      output busy,
      output waiting,
      output waiting_ctx
  );
endinterface

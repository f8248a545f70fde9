// Scheduler to rate recovery: load one job's burst into an input buffer
interface wk_load_if;
  import wk_pkg::*;

  logic start_valid;
  logic start_ready;
  job_t job;
  logic buf_sel;

  logic done;
  status_e done_status;
  phase_e done_phase;
  logic done_discarded;

  logic abort;
  logic busy;
  logic waiting;
  phase_e waiting_phase;

  modport sched(
      output start_valid,
      input start_ready,
      output job,
      output buf_sel,
      input done,
      input done_status,
      input done_phase,
      input done_discarded,
      output abort,
      input busy,
      input waiting,
      input waiting_phase
  );

  modport unit(
      input start_valid,
      output start_ready,
      input job,
      input buf_sel,
      output done,
      output done_status,
      output done_phase,
      output done_discarded,
      input abort,
      output busy,
      output waiting,
      output waiting_phase
  );
endinterface

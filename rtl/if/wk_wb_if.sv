// Scheduler to soft-buffer manager: one read-out of a decoded job's input buffer, which writes
// the HARQ record of a failed decode (record), the soft output of an export job
// (job.export_soft), or both from one walk
interface wk_wb_if;
  import wk_pkg::*;

  logic start_valid;
  logic start_ready;
  job_t job;
  logic buf_sel;
  logic record;

  logic released;

  logic record_done;
  logic done;
  status_e done_status;
  phase_e done_phase;
  logic pending;

  logic stop;
  logic abort;
  logic busy;
  logic waiting;
  phase_e waiting_phase;
  logic issued;
  logic retired;

  modport sched(
      output start_valid,
      input start_ready,
      output job,
      output buf_sel,
      output record,
      input released,
      input record_done,
      input done,
      input done_status,
      input done_phase,
      input pending,
      output stop,
      output abort,
      input busy,
      input waiting,
      input waiting_phase,
      input issued,
      input retired
  );

  modport unit(
      input start_valid,
      output start_ready,
      input job,
      input buf_sel,
      input record,
      output released,
      output record_done,
      output done,
      output done_status,
      output done_phase,
      output pending,
      input stop,
      input abort,
      output busy,
      output waiting,
      output waiting_phase,
      output issued,
      output retired
  );
endinterface

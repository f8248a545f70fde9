// Scheduler to soft-buffer manager: write one failed job's input buffer back as its HARQ record
interface wk_wb_if;
  import wk_pkg::*;

  logic start_valid;
  logic start_ready;
  job_t job;
  logic buf_sel;

  logic released;

  logic done;
  status_e done_status;

  logic abort;
  logic busy;
  logic waiting;
  logic issued;
  logic retired;

  modport sched(
      output start_valid,
      input start_ready,
      output job,
      output buf_sel,
      input released,
      input done,
      input done_status,
      output abort,
      input busy,
      input waiting,
      input issued,
      input retired
  );

  modport unit(
      input start_valid,
      output start_ready,
      input job,
      input buf_sel,
      output released,
      output done,
      output done_status,
      input abort,
      output busy,
      output waiting,
      output issued,
      output retired
  );
endinterface

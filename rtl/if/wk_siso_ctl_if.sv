// Iteration control to the SISO array: job and half-iteration sequencing
interface wk_siso_ctl_if;
  import wk_pkg::*;

  logic job_start;
  logic hi_start;
  logic hi_interleaved;
  code_e code;
  logic log_map;
  logic export_soft;
  logic [3:0] hi_iter;
  logic [SegLenWidth-1:0] seg_len;
  logic hi_done;
  logic abort;
  logic busy;

  modport ctrl(
      output code,
      output log_map,
      output export_soft,
      output job_start,
      output hi_start,
      output hi_interleaved,
      output hi_iter,
      output seg_len,
      input hi_done,
      output abort,
      input busy
  );

  modport siso(
      input code,
      input log_map,
      input export_soft,
      input job_start,
      input hi_start,
      input hi_interleaved,
      input hi_iter,
      input seg_len,
      output hi_done,
      input abort,
      output busy
  );
endinterface

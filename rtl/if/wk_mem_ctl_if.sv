// Iteration control to the memories and address generator: half-iteration set-up and plane reads
interface wk_mem_ctl_if #(
    parameter int NumSiso = 8
);
  import wk_pkg::*;

  localparam int PairWidth = $clog2(KMax / NumSiso / 2);

  logic prepare;
  logic hi_start;
  logic buf_sel;
  logic interleaved;
  code_e code;
  logic rd_copy;
  logic apr_zero;
  logic serialize;
  logic [KWidth-1:0] k;
  logic [SegLenWidth-1:0] seg_len;
  il_entry_t entry;

  logic conflict;

  logic pl_valid;
  logic pl_copy;
  logic [PairWidth-1:0] pl_pair;
  logic pl_data_valid;
  logic [NumSiso-1:0][1:0] pl_data;

  modport ctrl(
      output code,
      output prepare,
      output hi_start,
      output buf_sel,
      output interleaved,
      output rd_copy,
      output apr_zero,
      output serialize,
      output k,
      output seg_len,
      output entry,
      input conflict,
      output pl_valid,
      output pl_copy,
      output pl_pair,
      input pl_data_valid,
      input pl_data
  );

  modport mem(
      input code,
      input hi_start,
      input buf_sel,
      input interleaved,
      input rd_copy,
      input apr_zero,
      input serialize,
      input k,
      input seg_len,
      input entry,
      input pl_valid,
      input pl_copy,
      input pl_pair,
      output pl_data_valid,
      output pl_data
  );

  modport agen(
      input code,
      input prepare,
      input hi_start,
      input interleaved,
      input serialize,
      input k,
      input seg_len,
      input entry,
      output conflict
  );
endinterface

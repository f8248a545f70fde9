// Rate recovery to the channel LLR buffers: one shared offset, all segments at once
interface wk_llr_wr_if #(
    parameter int NumSiso = 8
);
  import wk_pkg::*;

  localparam int PairWidth = $clog2(KMax / NumSiso / 2);

  logic valid;
  logic buf_sel;
  logic [1:0] stream;
  logic [PairWidth-1:0] pair;
  logic odd;
  logic [NumSiso-1:0][LlrWidth-1:0] data;

  logic tail_valid;
  logic [3:0] tail_index;
  logic [LlrWidth-1:0] tail_data;

  modport unit(
      output valid,
      output buf_sel,
      output stream,
      output pair,
      output odd,
      output data,
      output tail_valid,
      output tail_index,
      output tail_data
  );

  modport mem(
      input valid,
      input buf_sel,
      input stream,
      input pair,
      input odd,
      input data,
      input tail_valid,
      input tail_index,
      input tail_data
  );
endinterface

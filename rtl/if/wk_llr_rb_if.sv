// Rate recovery to the channel LLR buffers: read-back of a whole buffer for write-back and
// export. exp_data comes from the buffer's export area at the same address and latency.
// Tail positions have no export word.
interface wk_llr_rb_if #(
    parameter int NumSiso = 8
);
  import wk_pkg::*;

  localparam int PairWidth = $clog2(KMax / NumSiso / 2);

  logic valid;
  logic buf_sel;
  logic [1:0] stream;
  logic [PairWidth-1:0] pair;
  logic odd;

  logic data_valid;
  logic [NumSiso-1:0][LlrWidth-1:0] data;
  logic [NumSiso-1:0][LlrWidth-1:0] exp_data;
  logic [NumTail-1:0][LlrWidth-1:0] tail;

  modport unit(
      output valid,
      output buf_sel,
      output stream,
      output pair,
      output odd,
      input data_valid,
      input data,
      input exp_data,
      input tail
  );

  modport mem(
      input valid,
      input buf_sel,
      input stream,
      input pair,
      input odd,
      output data_valid,
      output data,
      output exp_data,
      output tail
  );
endinterface

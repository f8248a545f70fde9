// SISO array to the LLR and extrinsic memories: step reads and extrinsic writes
interface wk_siso_mem_if #(
    parameter int NumSiso = 8
);
  import wk_pkg::*;

  localparam int PairWidth = $clog2(KMax / NumSiso / 2);

  logic stall;

  logic rd_valid;
  logic [PairWidth-1:0] rd_pair;
  logic rd_data_valid;
  logic [NumSiso-1:0][1:0][LlrWidth-1:0] rd_sys;
  logic [NumSiso-1:0][1:0][LlrWidth-1:0] rd_par;
  logic [NumSiso-1:0][1:0][ExtWidth-1:0] rd_apr;
  logic [NumSiso-1:0][ExtWidth-1:0] rd_apr11;
  logic [NumSiso-1:0][1:0] rd_oth;

  logic wr_valid;
  logic [PairWidth-1:0] wr_pair;
  logic [NumSiso-1:0][1:0][ExtWidth-1:0] wr_ext;
  logic [NumSiso-1:0][ExtWidth-1:0] wr_ext11;
  logic [NumSiso-1:0][1:0] wr_dec;
  logic [NumSiso-1:0][1:0] wr_oth;

  logic [NumTail-1:0][LlrWidth-1:0] tail_llr;

  // Soft-output export: decoder d writes segment d at its own step pair, with no crossbar.
  // A natural half-iteration writes the systematic and parity-1 word, an interleaved one
  // the parity-2 word.
  logic exp_valid;
  logic exp_parity2;
  logic [PairWidth-1:0] exp_pair;
  logic [NumSiso-1:0][1:0][LlrWidth-1:0] exp_sys;
  logic [NumSiso-1:0][1:0][LlrWidth-1:0] exp_par;

  modport siso(
      output wr_ext11,
      input rd_apr11,
      input stall,
      output rd_valid,
      output rd_pair,
      input rd_data_valid,
      input rd_sys,
      input rd_par,
      input rd_apr,
      input rd_oth,
      output wr_valid,
      output wr_pair,
      output wr_ext,
      output wr_dec,
      output wr_oth,
      input tail_llr,
      output exp_valid,
      output exp_parity2,
      output exp_pair,
      output exp_sys,
      output exp_par
  );

  modport mem(
      input wr_ext11,
      output rd_apr11,
      output stall,
      input rd_valid,
      input rd_pair,
      output rd_data_valid,
      output rd_sys,
      output rd_par,
      output rd_apr,
      output rd_oth,
      input wr_valid,
      input wr_pair,
      input wr_ext,
      input wr_dec,
      input wr_oth,
      output tail_llr,
      input exp_valid,
      input exp_parity2,
      input exp_pair,
      input exp_sys,
      input exp_par
  );

  modport monitor(
      input stall,
      input rd_valid,
      input rd_pair,
      input rd_data_valid,
      input wr_valid,
      input wr_pair,
      input wr_dec,
      input wr_oth,
      input exp_valid,
      input exp_parity2,
      input exp_pair
  );
endinterface

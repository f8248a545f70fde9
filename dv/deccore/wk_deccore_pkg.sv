// Decoder calls of the reference model that take the code of a job
package wk_deccore_pkg;

  // Codes and double-binary step fields of the model
  localparam int ModelBinary = 0;
  localparam int ModelDoubleBinary = 1;
  localparam int InApr11 = 4;
  localparam int OutExt11 = 2;

  // Whole decode and step-level decoder
  import "DPI-C" function int wk_deccore_decode(
    input int code,
    input int k,
    input int nwin,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input int max_iter,
    input int early_term,
    input byte cb[],
    output byte unsigned payload[],
    output int half_iters,
    output int crc_pass,
    output int crc_rem,
    output int conflict
  );
  import "DPI-C" function chandle wk_deccore_dec_open(
    input int code,
    input int k,
    input int nwin,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input int max_iter,
    input byte cb[]
  );

endpackage

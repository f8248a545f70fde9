// Reference model imports. Byte arrays are open arrays, and with Verilator the
// actual argument must be a fixed-size unpacked array (a dynamic array is refused),
// so testbenches size them for the largest block (NcbMax, KMax / 8).
package wk_model_dpi_pkg;

  // Decoder step fields
  localparam int InSys = 0;
  localparam int InPar = 1;
  localparam int InApr = 2;
  localparam int InOth = 3;
  localparam int OutExt = 0;
  localparam int OutDec = 1;

  // Interleaver table
  import "DPI-C" function int wk_dpi_tbl_default(
    input  int index,
    output int p,
    output int q0,
    output int q1,
    output int q2,
    output int q3
  );
  import "DPI-C" function int wk_dpi_tbl_check(
    input  int k,
    input  int p,
    input  int q0,
    input  int q1,
    input  int q2,
    input  int q3,
    output int contention_free,
    output int min_spread
  );
  import "DPI-C" function int wk_dpi_pi(
    input int k,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input int i
  );

  // Encoder, rate matching and channel
  import "DPI-C" function void wk_dpi_encode(
    input int k,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input byte unsigned payload[],
    output byte unsigned cbits[]
  );
  import "DPI-C" function void wk_dpi_rate_match(
    input int k,
    input int rv,
    input int e,
    input byte unsigned cbits[],
    output byte unsigned bits[]
  );
  import "DPI-C" function void wk_dpi_pack_bits(
    input int nbits,
    input byte unsigned bits[],
    output byte unsigned bytes[]
  );
  import "DPI-C" function void wk_dpi_awgn(
    input longint unsigned seed,
    input real es_n0_db,
    input real scale,
    input int e,
    input byte unsigned bits[],
    output byte llr[]
  );
  import "DPI-C" function void wk_dpi_derate(
    input int k,
    input int rv,
    input int e,
    input byte burst[],
    input byte stored[],
    input int combine,
    output byte cb[]
  );
  import "DPI-C" function int wk_dpi_stream_llr(
    input int k,
    input byte cb[],
    input int stream,
    input int i
  );

  // Whole decode
  import "DPI-C" function int wk_dpi_decode(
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

  // Step-level decoder
  import "DPI-C" function chandle wk_dpi_dec_open(
    input int k,
    input int nwin,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input int max_iter,
    input int early_term,
    input byte cb[]
  );
  import "DPI-C" function void wk_dpi_dec_run_half(
    input chandle dec,
    input int h
  );
  import "DPI-C" function int wk_dpi_dec_in(
    input chandle dec,
    input int field,
    input int t
  );
  import "DPI-C" function int wk_dpi_dec_out(
    input chandle dec,
    input int field,
    input int t
  );
  import "DPI-C" function int wk_dpi_dec_tail_beta(
    input chandle dec,
    input int code,
    input int state
  );
  import "DPI-C" function int wk_dpi_dec_stop_check(
    input chandle dec,
    input int h,
    output int crc_pass,
    output int agree
  );
  import "DPI-C" function int wk_dpi_dec_limit(
    input chandle dec,
    output int conflict
  );
  import "DPI-C" function void wk_dpi_dec_close(input chandle dec);

  // Decoder of either code: the binary imports above with the code first (CodeBinary 0,
  // CodeDoubleBinary 1 of wk_pkg::code_e). For the double-binary code, field t = 2j + e is
  // member e of step j (e = 0: A, Y, the value of 10, the A decision; e = 1: B, W, the value
  // of 01, the B decision), and InApr11 and OutExt11 are addressed by the step j. There is
  // no tail beta (wk_dpi_dec_tail_beta returns 0).
  localparam int InApr11 = 4;
  localparam int OutExt11 = 2;
  import "DPI-C" function int wk_dpi_decode_code(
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
  import "DPI-C" function chandle wk_dpi_dec_open_code(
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
    input byte cb[]
  );
  import "DPI-C" function int wk_dpi_dec_max_span(input chandle dec);

  // Decoder of either code in either mode: the *_code imports with log_map after the code
  // (0 max-log-MAP, 1 log-MAP). The step-level imports take a handle of either mode.
  import "DPI-C" function int wk_dpi_decode_mode(
    input int code,
    input int log_map,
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
  import "DPI-C" function chandle wk_dpi_dec_open_mode(
    input int code,
    input int log_map,
    input int k,
    input int nwin,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input int max_iter,
    input int early_term,
    input byte cb[]
  );

  // Soft-output export: the mode import with the code extrinsics X in circular-buffer order,
  // and the soft-output bytes of a job. wk_dpi_dec_out gives the step values as fields 3
  // (systematic) and 4 (parity).
  import "DPI-C" function int wk_dpi_decode_export(
    input int code,
    input int log_map,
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
    output int conflict,
    output byte xcb[]
  );
  import "DPI-C" function void wk_dpi_export_bytes(
    input int code,
    input int k,
    input int rv,
    input int e,
    input byte xcb[],
    input byte cb[],
    input byte burst[],
    output byte out[]
  );

  // HARQ record checksum
  import "DPI-C" function int unsigned wk_dpi_crc32(
    input byte unsigned bytes[],
    input int nbytes,
    input int unsigned crc
  );

  // HARQ records
  localparam int RecordOk = 0;
  localparam int RecordHeader = 1;
  localparam int RecordCrc = 2;
  import "DPI-C" function longint unsigned wk_dpi_record_addr(
    input longint unsigned sb_base,
    input int unsigned sb_stride,
    input int pid
  );
  import "DPI-C" function void wk_dpi_record_build(
    input int pid,
    input int ndi,
    input int k,
    input int seq,
    input byte cb[],
    output byte unsigned record[]
  );
  import "DPI-C" function int wk_dpi_record_check(
    input byte unsigned record[],
    input int pid,
    input int ndi,
    input int k,
    input int seq
  );
  import "DPI-C" function int wk_dpi_record_load(
    input int k,
    input int rv,
    input int e,
    input byte burst[],
    input int combine,
    input byte unsigned record[],
    input int pid,
    input int ndi,
    input int seq,
    output byte cb[]
  );

  // Double-binary code and the code-selected encode side: code 0 is the binary code and 1
  // the double-binary code (wk_pkg::code_e). Arrays are sized for the binary Ncb, which is
  // the larger one.
  import "DPI-C" function int wk_dpi_db_tbl_default(
    input  int index,
    output int p,
    output int q0,
    output int q1,
    output int q2,
    output int q3
  );
  import "DPI-C" function int wk_dpi_db_tbl_check(
    input  int k,
    input  int p,
    input  int q0,
    input  int q1,
    input  int q2,
    input  int q3,
    output int min_spread
  );
  import "DPI-C" function int wk_dpi_db_pi(
    input int k,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input int j
  );
  import "DPI-C" function int wk_dpi_db_swap(input int j);
  import "DPI-C" function int wk_dpi_db_circulation(
    input int n_mod7,
    input int s0
  );
  import "DPI-C" function int wk_dpi_db_encode_states(
    input int k,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input byte unsigned payload[],
    output int s0_1,
    output int sc_1,
    output int s0_2,
    output int sc_2
  );
  import "DPI-C" function void wk_dpi_encode_code(
    input int code,
    input int k,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input byte unsigned payload[],
    output byte unsigned cbits[]
  );
  import "DPI-C" function void wk_dpi_rate_match_code(
    input int code,
    input int k,
    input int rv,
    input int e,
    input byte unsigned cbits[],
    output byte unsigned bits[]
  );
  import "DPI-C" function void wk_dpi_encode_burst_code(
    input int code,
    input int k,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input int rv,
    input int e,
    input byte unsigned payload[],
    output byte unsigned bits[]
  );
  import "DPI-C" function void wk_dpi_derate_code(
    input int code,
    input int k,
    input int rv,
    input int e,
    input byte burst[],
    input byte stored[],
    input int combine,
    output byte cb[]
  );
  import "DPI-C" function int wk_dpi_stream_llr_code(
    input int code,
    input int k,
    input byte cb[],
    input int stream,
    input int i
  );
  import "DPI-C" function void wk_dpi_record_build_code(
    input int code,
    input int pid,
    input int ndi,
    input int k,
    input int seq,
    input byte cb[],
    output byte unsigned record[]
  );
  import "DPI-C" function int wk_dpi_record_check_code(
    input int code,
    input byte unsigned record[],
    input int pid,
    input int ndi,
    input int k,
    input int seq
  );
  import "DPI-C" function int wk_dpi_record_load_code(
    input int code,
    input int k,
    input int rv,
    input int e,
    input byte burst[],
    input int combine,
    input byte unsigned record[],
    input int pid,
    input int ndi,
    input int seq,
    output byte cb[]
  );

endpackage

// Reference model calls of the encode tests
package wk_top_enc_pkg;

  import "DPI-C" function int wk_top_enc_gen(
    input int k,
    input int rv,
    input int e,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input int seed
  );
  import "DPI-C" function int wk_top_enc_gen_code(
    input int code,
    input int k,
    input int rv,
    input int e,
    input int p,
    input int q0,
    input int q1,
    input int q2,
    input int q3,
    input int seed
  );
  import "DPI-C" function int wk_top_enc_loopback_code(
    input int  code,
    input int  k,
    input int  rv,
    input int  e,
    input int  p,
    input int  q0,
    input int  q1,
    input int  q2,
    input int  q3,
    input real es_n0_db,
    input int  seed,
    input int  max_iter,
    input int  early_term,
    input int  nwin
  );
  import "DPI-C" function int wk_top_enc_payload(input int index);
  import "DPI-C" function int wk_top_enc_packed(input int index);
  import "DPI-C" function void wk_top_enc_set_packed(
    input int index,
    input int value
  );
  import "DPI-C" function int wk_top_enc_loopback(
    input int  k,
    input int  rv,
    input int  e,
    input int  p,
    input int  q0,
    input int  q1,
    input int  q2,
    input int  q3,
    input real es_n0_db,
    input int  seed,
    input int  max_iter,
    input int  early_term,
    input int  nwin
  );
  import "DPI-C" function int wk_top_enc_llr(input int index);
  import "DPI-C" function int wk_top_enc_decoded(input int index);
  import "DPI-C" function int wk_top_enc_res(input int field);

endpackage

// Reference model through DPI: encode, channel, de-rate-match and decode
module tb_model_smoke;
  import wk_pkg::*;
  import wk_model_dpi_pkg::*;

  localparam int WatchdogCycles = 10000;
  localparam int PayloadMax = KMax / 8;

  logic clk = 1'b0;
  int cycles = 0;
  int checks = 0;
  int errors = 0;

  byte unsigned payload[PayloadMax];
  byte unsigned decoded[PayloadMax];
  byte unsigned cbits[NcbMax];
  byte unsigned bits[NcbMax];
  byte llr[NcbMax];
  byte no_store[NcbMax];
  byte cb[NcbMax];
  byte unsigned text[9];
  byte unsigned record[NcbMax+32];

  always #5 clk = ~clk;

  // Cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles)
      $fatal(1, "tb_model_smoke: FAIL, watchdog after %0d cycles", cycles);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("tb_model_smoke: mismatch: %s", what);
    end
  endtask

  task automatic run_case(input int k, input int e, input int rv, input int nwin,
                          input longint unsigned seed);
    int p, q0, q1, q2, q3;
    int half_iters, crc_pass, crc_rem, conflict, rc;
    int bytes;
    bit same;

    bytes = (k - 24) / 8;
    for (int n = 0; n < bytes; n++) payload[n] = 8'($urandom);
    void'(wk_dpi_tbl_default(k / KStep - 1, p, q0, q1, q2, q3));

    wk_dpi_encode(k, p, q0, q1, q2, q3, payload, cbits);
    wk_dpi_rate_match(k, rv, e, cbits, bits);
    wk_dpi_awgn(seed, 6.0, 2.0, e, bits, llr);
    wk_dpi_derate(k, rv, e, llr, no_store, 0, cb);
    rc = wk_dpi_decode(k, nwin, p, q0, q1, q2, q3, 8, 1, cb, decoded, half_iters, crc_pass, crc_rem,
                       conflict);

    same = 1'b1;
    for (int n = 0; n < bytes; n++) if (decoded[n] != payload[n]) same = 1'b0;
    check(rc == 0 && crc_pass == 1 && crc_rem == 0 && same && conflict == 0, $sformatf(
          "K=%0d E=%0d rv=%0d nwin=%0d: rc %0d crc %0d payload %0d",
          k,
          e,
          rv,
          nwin,
          rc,
          crc_pass,
          same
          ));
    $display("tb_model_smoke: K=%0d E=%0d rv=%0d nwin=%0d decoded in %0d half-iterations", k, e,
             rv, nwin, half_iters);
  endtask

  // Step-level decode against the whole decode
  task automatic run_steps(input int k);
    int p, q0, q1, q2, q3, half_iters, crc_pass, crc_rem, conflict, agree, stop, limit;
    chandle dec;

    void'(wk_dpi_tbl_default(k / KStep - 1, p, q0, q1, q2, q3));
    void'(wk_dpi_decode(
        k, 8, p, q0, q1, q2, q3, 4, 1, cb, decoded, half_iters, crc_pass, crc_rem, conflict
    ));
    dec = wk_dpi_dec_open(k, 8, p, q0, q1, q2, q3, 4, 1, cb);
    check(dec != null, "decoder handle");
    limit = wk_dpi_dec_limit(dec, conflict);
    check(limit == 4 && conflict == 0, "iteration limit");
    stop = 0;
    for (int h = 0; h < 2 * limit && !stop; h++) begin
      wk_dpi_dec_run_half(dec, h);
      check(wk_dpi_dec_in(dec, InSys, 5) == wk_dpi_stream_llr(
            k, cb, 0, (h % 2) ? wk_dpi_pi(k, p, q0, q1, q2, q3, 5) : 5), "systematic input");
      stop = wk_dpi_dec_stop_check(dec, h, crc_pass, agree);
      if (stop || h == 2 * limit - 1) check(h + 1 == half_iters, "half-iteration count");
    end
    check(wk_dpi_dec_tail_beta(dec, 0, 0) inside {[0 : 1023]}, "tail beta range");
    wk_dpi_dec_close(dec);
  endtask

  // Double-binary encode side: burst, circulation states, de-rate-matching and records
  task automatic run_db(input int k, input int rv, input int e);
    int p, q0, q1, q2, q3, s0_1, sc_1, s0_2, sc_2, ends, ncb, k0, bad;
    int code;
    logic [2:0] n_mod7;
    bit states_ok;

    code = int'(CodeDoubleBinary);
    ncb  = 3 * k;
    k0   = rv * (ncb / 4);
    for (int n = 0; n < (k - 24) / 8; n++) payload[n] = 8'($urandom);
    void'(wk_dpi_db_tbl_default(k / KStep - 1, p, q0, q1, q2, q3));

    wk_dpi_encode_code(code, k, p, q0, q1, q2, q3, payload, cbits);
    wk_dpi_encode_burst_code(code, k, p, q0, q1, q2, q3, rv, e, payload, bits);
    bad = 0;
    for (int n = 0; n < e; n++) if (bits[n] != cbits[(k0+n)%ncb]) bad++;
    check(bad == 0, $sformatf("double-binary K=%0d rv=%0d burst: %0d bits differ", k, rv, bad));

    ends = wk_dpi_db_encode_states(k, p, q0, q1, q2, q3, payload, s0_1, sc_1, s0_2, sc_2);
    n_mod7 = 3'((k / 2) % 7);
    states_ok = ends == 1 && sc_1 == int'(circulation_state(n_mod7, 3'(s0_1)));
    states_ok &= sc_2 == int'(circulation_state(n_mod7, 3'(s0_2)));
    check(states_ok, $sformatf(
          "double-binary K=%0d: S0 %0d/%0d Sc %0d/%0d", k, s0_1, s0_2, sc_1, sc_2));

    for (int n = 0; n < e; n++) llr[n] = bits[n] != 0 ? -8'sd20 : 8'sd20;
    wk_dpi_derate_code(code, k, rv, e, llr, no_store, 0, cb);
    bad = 0;
    for (int n = 0; n < e; n++) if (cb[(k0+n)%ncb] != llr[n]) bad++;
    check(bad == 0, $sformatf("double-binary K=%0d rv=%0d de-rate-matching", k, rv));
    check(wk_dpi_stream_llr_code(code, k, cb, 3, 0) == 0, "double-binary code has no tail");

    wk_dpi_record_build_code(code, 7, 1, k, 300, cb, record);
    check(record[5] == 8'h03, "double-binary record FLAGS");
    check(wk_dpi_record_check_code(code, record, 7, 1, k, 300) == RecordOk,
          "double-binary record accepted");
    check(wk_dpi_record_check_code(int'(CodeBinary), record, 7, 1, k, 300) == RecordHeader,
          "double-binary record refused by a binary job");
    check(wk_dpi_record_load_code(code, k, rv, e, llr, 1, record, 7, 1, 300, cb) == 0,
          "double-binary record combined");
    bad = 0;
    for (int n = 0; n < e; n++) if (cb[(k0+n)%ncb] != (llr[n] < 0 ? -8'sd31 : 8'sd31)) bad++;
    check(bad == 0, $sformatf("double-binary K=%0d combined buffer", k));
  endtask

  // Both modes of both codes through the mode imports: max-log equals the code imports, and
  // log-MAP decodes a burst at 4 units per nat
  task automatic run_mode(input int code, input int k, input longint unsigned seed);
    int p, q0, q1, q2, q3, e, half_iters, crc_pass, crc_rem, conflict, rc;
    int ref_rc, ref_half, ref_pass, ref_rem, ref_conflict, limit, stop, agree;
    byte unsigned ref_decoded[PayloadMax];
    chandle dec;
    bit same;

    e = code == int'(CodeDoubleBinary) ? 3 * k : 3 * k + 12;
    for (int n = 0; n < (k - 24) / 8; n++) payload[n] = 8'($urandom);
    if (code == int'(CodeDoubleBinary))
      void'(wk_dpi_db_tbl_default(k / KStep - 1, p, q0, q1, q2, q3));
    else void'(wk_dpi_tbl_default(k / KStep - 1, p, q0, q1, q2, q3));
    wk_dpi_encode_burst_code(code, k, p, q0, q1, q2, q3, 0, e, payload, bits);
    wk_dpi_awgn(seed, -2.0, 4.0, e, bits, llr);
    wk_dpi_derate_code(code, k, 0, e, llr, no_store, 0, cb);

    rc = wk_dpi_decode_mode(code, 0, k, 8, p, q0, q1, q2, q3, 8, 1, cb, decoded, half_iters,
                            crc_pass, crc_rem, conflict);
    ref_rc = wk_dpi_decode_code(
        code,
        k,
        8,
        p,
        q0,
        q1,
        q2,
        q3,
        8,
        1,
        cb,
        ref_decoded,
        ref_half,
        ref_pass,
        ref_rem,
        ref_conflict
    );
    same = 1'b1;
    for (int n = 0; n < (k - 24) / 8; n++) if (decoded[n] != ref_decoded[n]) same = 1'b0;
    check(rc == 0 && ref_rc == 0 && same && half_iters == ref_half && crc_rem == ref_rem, $sformatf(
          "code %0d K=%0d max-log mode equals the code import", code, k));

    rc = wk_dpi_decode_mode(code, 1, k, 8, p, q0, q1, q2, q3, 8, 1, cb, decoded, half_iters,
                            crc_pass, crc_rem, conflict);
    same = 1'b1;
    for (int n = 0; n < (k - 24) / 8; n++) if (decoded[n] != payload[n]) same = 1'b0;
    check(rc == 0 && crc_pass == 1 && same, $sformatf(
          "code %0d K=%0d log-MAP: rc %0d crc %0d payload %0d", code, k, rc, crc_pass, same));
    $display("tb_model_smoke: code %0d K=%0d log-MAP decoded in %0d half-iterations", code, k,
             half_iters);

    dec = wk_dpi_dec_open_mode(code, 1, k, 8, p, q0, q1, q2, q3, 8, 1, cb);
    check(dec != null, "log-MAP decoder handle");
    limit = wk_dpi_dec_limit(dec, conflict);
    stop  = 0;
    for (int h = 0; h < 2 * limit && !stop; h++) begin
      wk_dpi_dec_run_half(dec, h);
      stop = wk_dpi_dec_stop_check(dec, h, crc_pass, agree);
      if (stop || h == 2 * limit - 1) check(h + 1 == half_iters, "log-MAP half-iteration count");
    end
    check(wk_dpi_dec_max_span(dec) < 512, "log-MAP span");
    wk_dpi_dec_close(dec);
  endtask

  // Soft-output export: the decode equals the mode import, the planes agree with the step
  // fields, and the bytes of a burst that is not combined are X itself
  task automatic run_export(input int code, input int log_map, input int k, input int rv,
                            input longint unsigned seed);
    int p, q0, q1, q2, q3, e, ncb, k0, half_iters, crc_pass, crc_rem, conflict, rc;
    int ref_half, ref_pass, ref_rem, ref_conflict, bad, tail;
    byte xcb[NcbMax];
    byte soft_bytes[NcbMax];
    byte unsigned ref_decoded[PayloadMax];
    chandle dec;

    ncb = code == int'(CodeDoubleBinary) ? 3 * k : 3 * k + 12;
    e = 2 * k;
    k0 = rv * (ncb / 4);
    for (int n = 0; n < (k - 24) / 8; n++) payload[n] = 8'($urandom);
    if (code == int'(CodeDoubleBinary))
      void'(wk_dpi_db_tbl_default(k / KStep - 1, p, q0, q1, q2, q3));
    else void'(wk_dpi_tbl_default(k / KStep - 1, p, q0, q1, q2, q3));
    wk_dpi_encode_burst_code(code, k, p, q0, q1, q2, q3, rv, e, payload, bits);
    wk_dpi_awgn(seed, 1.0, 4.0, e, bits, llr);
    wk_dpi_derate_code(code, k, rv, e, llr, no_store, 0, cb);

    rc = wk_dpi_decode_export(code, log_map, k, 8, p, q0, q1, q2, q3, 4, 0, cb, decoded,
                              half_iters, crc_pass, crc_rem, conflict, xcb);
    void'(wk_dpi_decode_mode(code, log_map, k, 8, p, q0, q1, q2, q3, 4, 0, cb, ref_decoded,
                             ref_half, ref_pass, ref_rem, ref_conflict));
    check(rc == 0 && half_iters == ref_half && crc_rem == ref_rem, $sformatf(
          "export code %0d mode %0d K=%0d decode equals the mode import", code, log_map, k));

    // Last two halves through the step fields: systematic of h=6, parity 2 of h=7
    dec = wk_dpi_dec_open_mode(code, log_map, k, 8, p, q0, q1, q2, q3, 4, 0, cb);
    bad = 0;
    for (int h = 0; h < 8; h++) begin
      wk_dpi_dec_run_half(dec, h);
      if (h == 6)
        for (int i = 0; i < k; i++)
          if (xcb[wk_subblock_column(k, i)] != byte'(wk_dpi_dec_out(dec, 3, i))) bad++;
      if (h == 7)
        for (int i = 0; i < k; i++)
          if (xcb[k + 2 * wk_subblock_column(k, i) + 1] != byte'(wk_dpi_dec_out(dec, 4, i))) bad++;
    end
    wk_dpi_dec_close(dec);
    check(bad == 0, $sformatf("export code %0d mode %0d K=%0d: X from fields 3 and 4 (%0d differ)",
                              code, log_map, k, bad));

    wk_dpi_export_bytes(code, k, rv, e, xcb, cb, llr, soft_bytes);
    bad  = 0;
    tail = 0;
    for (int j = 0; j < e; j++) begin
      int position;
      position = (k0 + j) % ncb;
      if (position >= 3 * k) begin
        if (soft_bytes[j] != 0) bad++;
        tail++;
      end else if (soft_bytes[j] != xcb[position]) bad++;
    end
    check(bad == 0, $sformatf("export code %0d mode %0d K=%0d rv %0d: bytes are X (%0d differ)",
                              code, log_map, k, rv, bad));
    $display("tb_model_smoke: export code %0d mode %0d K=%0d rv %0d, %0d tail bytes", code,
             log_map, k, rv, tail);
  endtask

  // Column of the sub-block interleaver that carries stream index i
  function automatic int wk_subblock_column(input int k, input int i);
    int rows, column;
    rows   = k / 32;
    column = 0;
    for (int b = 0; b < 5; b++) column |= ((i % 32) >> b & 1) << (4 - b);
    return column * rows + i / 32;
  endfunction

  initial begin
    repeat (2) @(posedge clk);
    run_case(1024, 3 * 1024 + 12, 0, 8, 64'd1);
    @(posedge clk);
    run_case(256, (6 * 256 + 4) / 5, 0, 8, 64'd2);
    @(posedge clk);
    run_case(6144, 3 * 6144 + 12, 3, 2, 64'd3);
    @(posedge clk);
    run_case(1024, 3 * 1024 + 12, 2, 8, 64'd4);
    run_steps(1024);
    @(posedge clk);

    for (int index = 0; index < TableEntries; index++) begin
      int p, q0, q1, q2, q3;
      il_entry_t entry;
      void'(wk_dpi_tbl_default(index, p, q0, q1, q2, q3));
      entry = wk_il_default_pkg::DefaultTable[index];
      check(
          int'(entry.p) == p && int'(entry.q[0]) == q0 && int'(entry.q[1]) == q1 &&
            int'(entry.q[2]) == q2 && int'(entry.q[3]) == q3,
          $sformatf("default table entry %0d", index));
    end

    // Double-binary bank, circulation table and encode side
    for (int index = 0; index < TableEntries; index++) begin
      int p, q0, q1, q2, q3, spread;
      il_entry_t entry;
      void'(wk_dpi_db_tbl_default(index, p, q0, q1, q2, q3));
      entry = wk_il_default_pkg::DbDefaultTable[index];
      check(
          int'(entry.p) == p && int'(entry.q[0]) == q0 && int'(entry.q[1]) == q1 &&
            int'(entry.q[2]) == q2 && int'(entry.q[3]) == q3,
          $sformatf("double-binary default table entry %0d", index));
      if (index >= 3)
        check(wk_dpi_db_tbl_check(KStep * (index + 1), p, q0, q1, q2, q3, spread) == 1, $sformatf(
              "double-binary default entry %0d is a bijection", index));
    end
    for (int m = 1; m < 7; m++) begin
      for (int s0 = 0; s0 < 8; s0++) begin
        int sc;
        sc = wk_dpi_db_circulation(m, s0);
        check(int'(circulation_state(3'(m), 3'(s0))) == sc, $sformatf(
              "circulation state N mod 7 = %0d, S0 = %0d", m, s0));
      end
    end
    run_db(256, 0, (6 * 256 + 4) / 5);
    run_db(576, 3, (6 * 576 + 4) / 5);
    run_db(8192, 1, 3 * 8192);
    @(posedge clk);

    run_mode(int'(CodeBinary), 1024, 64'd11);
    run_mode(int'(CodeDoubleBinary), 1024, 64'd12);
    @(posedge clk);

    run_export(int'(CodeBinary), 0, 1024, 3, 64'd21);
    run_export(int'(CodeBinary), 1, 256, 2, 64'd22);
    run_export(int'(CodeDoubleBinary), 0, 512, 3, 64'd23);
    run_export(int'(CodeDoubleBinary), 1, 1024, 1, 64'd24);
    @(posedge clk);

    text = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    check(wk_dpi_crc32(text, 9, 0) == 32'hCBF4_3926, "CRC-32 check value");

    if (errors == 0) begin
      $display("tb_model_smoke: PASS (%0d checks)", checks);
      $finish;
    end else begin
      $fatal(1, "tb_model_smoke: FAIL (%0d of %0d checks)", errors, checks);
    end
  end
endmodule

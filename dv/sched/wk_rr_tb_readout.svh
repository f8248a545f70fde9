// Read-out tests of wk_rr_tb, included in the module. The buffer is the one the last load
// wrote, the export area is filled by the bench, and the expected soft bytes follow the
// formula of the interface specification (Soft-output export).

// Buffer read-back, two cycles of latency, the export area beside the LLRs
logic [LlrWidth-1:0] exp_word[3][MaxSegLen][NumSiso];
logic [1:0] rb_valid_pipe;
logic [1:0][NumSiso-1:0][LlrWidth-1:0] rb_data_pipe;
logic [1:0][NumSiso-1:0][LlrWidth-1:0] rb_exp_pipe;

always @(posedge clk) begin
  rb_valid_pipe <= {rb_valid_pipe[0], rst_n && llr_rb.valid};
  if (llr_rb.valid) begin
    int offset;
    offset = 2 * int'(llr_rb.pair) + int'(llr_rb.odd);
    for (int d = 0; d < NumSiso; d++) begin
      rb_data_pipe[0][d] <= word_data[llr_rb.stream][offset][d];
      rb_exp_pipe[0][d]  <= exp_word[llr_rb.stream][offset][d];
    end
  end
  rb_data_pipe[1] <= rb_data_pipe[0];
  rb_exp_pipe[1]  <= rb_exp_pipe[0];
end

assign llr_rb.data_valid = rb_valid_pipe[1];
assign llr_rb.data = rb_data_pipe[1];
assign llr_rb.exp_data = rb_exp_pipe[1];
always_comb begin
  for (int m = 0; m < NumTail; m++) llr_rb.tail[m] = tail_data[m];
end

// Record stream sink
byte rec_stream[NcbMax + 8];
int rec_bytes = 0;
int wb_ready_percent = 80;

// The sinks stall by a fixed pattern rather than by $urandom, so that they leave the random
// sequence of the load tests as it was
always @(posedge clk) sb.wb_ready <= rst_n && ((cycle * 37) % 100 < wb_ready_percent);

always @(posedge clk) begin
  if (rst_n && sb.wb_valid && sb.wb_ready) begin
    for (int b = 0; b < int'(sb.wb_count); b++) begin
      if (rec_bytes < NcbMax + 8) rec_stream[rec_bytes] = byte'(sb.wb_data[8*b+:8]);
      rec_bytes++;
    end
  end
end

// Soft-output write model: bytes land as they are taken, an error request raises error a
// while after its first beat, done a latency after the last beat or the stop
byte soft_mem[longint];
int soft_latency = 40;
int soft_error_request = -1;
int soft_error_after = 20;
int soft_requests = 0;
int soft_bytes_after_stop = 0;
bit soft_active = 1'b0;
bit soft_err_req;
bit soft_stop_seen;
bit soft_ready_ok;
longint soft_addr_next;
int soft_left;
int soft_wait;
int soft_err_wait;
bit soft_started;

assign soft_wr.req_ready = rst_n && !soft_active;
assign soft_wr.busy = soft_active;
assign soft_wr.dat_ready = soft_active && soft_left > 0 && soft_ready_ok;
assign soft_wr.abandoned = 1'b0;
assign soft_wr.axi_pending = soft_active && soft_started;

always @(posedge clk) soft_ready_ok <= ((cycle * 53) % 100 < 80);

always @(posedge clk) begin
  soft_wr.done <= 1'b0;
  soft_wr.done_error <= 1'b0;
  soft_wr.axi_beat <= 1'b0;
  if (!rst_n) begin
    soft_active <= 1'b0;
    soft_wr.error <= 1'b0;
  end else if (soft_wr.abort && soft_active) begin
    soft_active <= 1'b0;
    soft_wr.error <= 1'b0;
  end else begin
    if (soft_wr.req_valid && soft_wr.req_ready) begin
      soft_active <= 1'b1;
      soft_addr_next <= longint'(soft_wr.req_addr);
      soft_left <= int'(soft_wr.req_len);
      soft_err_req <= (soft_requests == soft_error_request);
      soft_stop_seen <= 1'b0;
      soft_started <= 1'b0;
      soft_wait <= soft_latency;
      soft_err_wait <= soft_error_after;
      soft_requests <= soft_requests + 1;
    end
    if (soft_active && soft_wr.stop) soft_stop_seen <= 1'b1;
    if (soft_wr.dat_valid && soft_wr.dat_ready) begin
      if (soft_stop_seen || soft_wr.stop) soft_bytes_after_stop += int'(soft_wr.dat_count);
      if (!soft_wr.error) begin
        for (int b = 0; b < int'(soft_wr.dat_count); b++) begin
          soft_mem[soft_addr_next+b] = byte'(soft_wr.dat_data[8*b+:8]);
        end
      end
      soft_addr_next <= soft_addr_next + longint'(soft_wr.dat_count);
      soft_left <= soft_left - int'(soft_wr.dat_count);
      soft_started <= 1'b1;
      soft_wait <= soft_latency;
    end else if (soft_active && soft_started && soft_wait > 0) begin
      soft_wait <= soft_wait - 1;
    end
    if (soft_active && soft_started && soft_err_req && !soft_wr.error) begin
      if (soft_err_wait > 0) soft_err_wait <= soft_err_wait - 1;
      else soft_wr.error <= 1'b1;
    end
    if (soft_active && (soft_left == 0 || soft_stop_seen) && (soft_wait == 0 || !soft_started)
        && !(soft_wr.dat_valid && soft_wr.dat_ready)) begin
      soft_wr.done <= 1'b1;
      soft_wr.done_error <= soft_wr.error;
      soft_wr.axi_beat <= soft_started;
      soft_wr.error <= 1'b0;
      soft_active <= 1'b0;
    end
  end
end

// Read-out driver
byte xcb[NcbMax];
byte soft_want[NcbMax];

initial begin
  sb.ro_valid = 1'b0;
  sb.ro_buf = 1'b0;
  sb.ro_k = '0;
  sb.ro_code = CodeBinary;
  sb.ro_abort = 1'b0;
  sb.ro_record = 1'b1;
  sb.ro_export = 1'b0;
  sb.ro_combine = 1'b0;
  sb.ro_e = '0;
  sb.ro_rv = '0;
  sb.ro_in_addr = '0;
  sb.ro_soft_addr = '0;
  sb.ro_stop = 1'b0;
  sb.so_abort = 1'b0;
end

function automatic int sat31(input int value);
  return (value > 31) ? 31 : (value < -31) ? -31 : value;
endfunction

// Export area of the last load and the soft bytes it should give
task automatic make_export(input int k, input int e, input int rv, input bit combine);
  int seg_len;
  int ncb;
  int k0;
  seg_len = k / NumSiso;
  ncb = code_next ? 3 * k : 3 * k + NumTail;
  k0 = rv * (ncb / 4);
  for (int p = 0; p < NcbMax; p++) xcb[p] = byte'($urandom_range(62) - 31);
  for (int s = 0; s < 3; s++)
  for (int o = 0; o < seg_len; o++)
  for (int d = 0; d < NumSiso; d++) begin
    exp_word[s][o][d] = LlrWidth'(wk_dpi_stream_llr_code(int'(code_next), k, xcb, s,
                                                         d * seg_len + o));
  end
  for (int j = 0; j < e; j++) begin
    int p;
    p = (k0 + j) % ncb;
    if (!code_next && p >= 3 * k) soft_want[j] = 0;
    else if (combine)
      soft_want[j] = byte'(sat31(int'(xcb[p]) + int'(cb[p]) - sat31(int'(burst[j]))));
    else soft_want[j] = xcb[p];
  end
endtask

// One read-out of the last load. abort_after >= 0 aborts it after that many cycles, and
// halt_after >= 0 raises the record stop after that many cycles.
task automatic run_readout(input int k, input int e, input int rv, input bit buf_sel,
                           input bit record, input bit export_soft, input bit combine,
                           input longint soft_addr, input int abort_after,
                           input int halt_after, output int cycles, output bit soft_error,
                           output bit burst_error);
  int start_cycle;
  rec_bytes = 0;
  sb.ro_buf <= buf_sel;
  sb.ro_k <= KWidth'(k);
  sb.ro_code <= code_e'(code_next);
  sb.ro_record <= record;
  sb.ro_export <= export_soft;
  sb.ro_combine <= combine;
  sb.ro_e <= EWidth'(e);
  sb.ro_rv <= 2'(rv);
  sb.ro_in_addr <= AddrWidth'(last_addr);
  sb.ro_soft_addr <= AddrWidth'(soft_addr);
  sb.ro_valid <= 1'b1;
  @(posedge clk);
  while (!sb.ro_ready) @(posedge clk);
  sb.ro_valid <= 1'b0;
  start_cycle = cycle;
  soft_error = 1'b0;
  burst_error = 1'b0;
  while (!sb.ro_done) begin
    @(posedge clk);
    if (sb.so_error) soft_error = 1'b1;
    if (sb.rb_error) burst_error = 1'b1;
    sb.ro_abort <= (abort_after >= 0 && cycle - start_cycle == abort_after);
    sb.so_abort <= (abort_after >= 0 && cycle - start_cycle == abort_after);
    if (halt_after >= 0 && cycle - start_cycle == halt_after) sb.ro_stop <= 1'b1;
  end
  sb.ro_abort <= 1'b0;
  sb.so_abort <= 1'b0;
  while (sb.so_pending) begin
    @(posedge clk);
    if (sb.so_error) soft_error = 1'b1;
  end
  sb.ro_stop <= 1'b0;
  cycles = cycle - start_cycle;
  repeat (4) @(posedge clk);
endtask

task automatic readout_and_check(input int k, input int e, input int rv, input bit record,
                                 input bit export_soft, input string name);
  int cycles;
  int load_cycles;
  int ncb;
  int errors;
  int rec_errors;
  bit soft_error;
  bit burst_error;
  bit buf_sel;
  longint soft_addr;
  buf_sel = 1'($urandom);
  ncb = code_next ? 3 * k : 3 * k + NumTail;
  load_and_check(k, e, rv, buf_sel, load_cycles);
  make_export(k, e, rv, combine_next);
  soft_addr = (longint'($urandom_range(255)) << 24) + longint'($urandom_range(4095));
  for (int j = -1; j <= e; j++) soft_mem[soft_addr+j] = -100;
  run_readout(k, e, rv, buf_sel, record, export_soft, combine_next, soft_addr, -1, -1, cycles,
              soft_error, burst_error);
  errors = 0;
  if (export_soft) begin
    for (int j = 0; j < e; j++) begin
      if (soft_mem[soft_addr+j] != soft_want[j]) begin
        if (errors < 4) $display("  soft byte %0d got %0d want %0d", j, soft_mem[soft_addr+j],
                                 soft_want[j]);
        errors++;
      end
    end
    if (soft_mem[soft_addr-1] != -100 || soft_mem[soft_addr+e] != -100) errors++;
  end
  rec_errors = 0;
  if (record) begin
    if (rec_bytes != ncb) rec_errors++;
    for (int p = 0; p < ncb && p < rec_bytes; p++) if (rec_stream[p] != cb[p]) rec_errors++;
  end else if (rec_bytes != 0) begin
    rec_errors++;
  end
  check(errors == 0 && rec_errors == 0 && !soft_error && !burst_error && !soft_wr.busy
          && !llr_rd.busy && soft_bytes_after_stop == 0, $sformatf(
        {"%s: read-out code %0d K=%0d E=%0d rv=%0d combine %0d record %0d export %0d: ",
         "%0d soft and %0d record errors"},
        name,
        code_next,
        k,
        e,
        rv,
        combine_next,
        record,
        export_soft,
        errors,
        rec_errors
        ));
endtask

task automatic readout_tests();
  int sizes[$] = '{256, 1024, 6144};
  int cycles;
  bit soft_error;
  bit burst_error;

  // Wrapped and unwrapped bursts, E at both ends, every rv, both codes, with and without
  // combining, the record stream beside the export or alone
  for (int code = 0; code < 2; code++) begin
    code_next = 1'(code);
    foreach (sizes[n]) begin
      int k;
      int ncb;
      k = sizes[n];
      ncb = code ? 3 * k : 3 * k + NumTail;
      for (int rv = 0; rv < 4; rv++) begin
        combine_next = 1'(rv[0]);
        readout_and_check(k, ncb, rv, 1'b0, 1'b1, "export, E = Ncb");
        readout_and_check(k, (6 * k + 4) / 5, rv, 1'(rv[1]), 1'b1, "export, E = ceil(6K/5)");
      end
      combine_next = 1'b0;
      readout_and_check(k, $urandom_range(ncb, (6 * k + 4) / 5), $urandom_range(3), 1'b1,
                        1'b0, "record alone");
    end
  end
  code_next = 1'b0;

  // Read-out time at K=6144 with export and record against Ncb / 8
  gap_percent = 0;
  wb_ready_percent = 100;
  combine_next = 1'b1;
  load_and_check(6144, 3 * 6144 + 12, 2, 1'b0, cycles);
  make_export(6144, 3 * 6144 + 12, 2, 1'b1);
  run_readout(6144, 3 * 6144 + 12, 2, 1'b0, 1'b1, 1'b1, 1'b1, 64'h10_0000, -1, -1, cycles,
              soft_error, burst_error);
  $display("K=6144 combining read-out with record and export: %0d cycles", cycles);
  check(cycles < (3 * 6144 + 12) / ((NumSiso < 8) ? NumSiso : 8) + 500,
        "K=6144 read-out within Ncb/min(8, NumSiso) + 500 cycles");
  gap_percent = 20;
  wb_ready_percent = 80;

  // Soft-output error, burst read error and record stop end the walk
  soft_error_request = soft_requests;
  load_and_check(8192, 3 * 8192 + 12, 3, 1'b1, cycles);
  make_export(8192, 3 * 8192 + 12, 3, 1'b1);
  run_readout(8192, 3 * 8192 + 12, 3, 1'b1, 1'b1, 1'b1, 1'b1, 64'h20_0000, -1, -1, cycles,
              soft_error, burst_error);
  check(soft_error && !burst_error && cycles < 500 && !soft_wr.busy && !llr_rd.busy
          && soft_bytes_after_stop == 0,
        $sformatf("soft-output error stops the read-out after %0d cycles", cycles));
  soft_error_request = -1;
  error_beat = 40;
  run_readout(8192, 3 * 8192 + 12, 3, 1'b1, 1'b1, 1'b1, 1'b1, 64'h20_0000, -1, -1, cycles,
              soft_error, burst_error);
  check(!soft_error && burst_error && !soft_wr.busy && !llr_rd.busy && soft_bytes_after_stop == 0,
        $sformatf("burst read error stops the read-out after %0d cycles", cycles));
  error_beat = -1;
  run_readout(8192, 3 * 8192 + 12, 3, 1'b1, 1'b1, 1'b1, 1'b1, 64'h20_0000, -1, 700, cycles,
              soft_error, burst_error);
  check(!soft_error && !burst_error && cycles < 1000 && !soft_wr.busy && !llr_rd.busy
          && soft_bytes_after_stop == 0,
        $sformatf("record stop ends the read-out after %0d cycles", cycles));

  // Aborts in mid-walk, then a clean read-out
  for (int at = 3; at < 2500; at += 397) begin
    run_readout(8192, 3 * 8192 + 12, 3, 1'b1, 1'b1, 1'b1, 1'b1, 64'h20_0000, at, -1, cycles,
                soft_error, burst_error);
    check(cycles < at + 100 && !soft_wr.busy && !llr_rd.busy && soft_bytes_after_stop == 0,
          $sformatf("read-out aborted at %0d ends after %0d cycles", at, cycles));
  end
  combine_next = 1'b1;
  readout_and_check(2112, 5000, 1, 1'b1, 1'b1, "read-out after aborts");
  combine_next = 1'b0;
endtask

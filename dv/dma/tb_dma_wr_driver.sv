// Write client of the DMA testbench: requests, data, aborts, stops and the memory check
module tb_dma_wr_driver
  import wk_pkg::*;
  import tb_dma_pkg::*;
#(
    parameter int Client = 0,
    parameter string Name = "wr"
) (
    input logic clk,
    wk_dma_wr_if.client port
);
  int cursor;
  int err_cursor;

  // Stream offset of the first byte in an error granule, or -1
  function automatic int first_error(int start, int len);
    for (int g = start / 32; g <= (start + len - 1) / 32; g++) begin
      if (tb_dma.u_mem.granule_err[g] != 2'b00) begin
        return (g * 32 > start) ? g * 32 - start : 0;
      end
    end
    return -1;
  endfunction

  function automatic bit check_image(int start, int len, string who);
    for (int a = start; a < start + len; a++) begin
      if (a >= WrRegionBase && a < MemBytes && tb_dma.known[a]
          && tb_dma.u_mem.mem[a] !== tb_dma.shadow[a]) begin
        fail($sformatf(
             "%s: memory at %0h is %h, expected %h", who, a, tb_dma.u_mem.mem[a], tb_dma.shadow[a]
             ));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // stop_after >= 0 stops once that many beats were taken, stop_on_error stops at
  // the first error the client reports
  task automatic do_write(int start, int len, int abort_after, int abort_wait, int valid_pct,
                          output bit ok, output longint took, input int stop_after = -1,
                          input bit stop_on_error = 1'b0);
    logic [7:0] data[];
    int err_at;
    int taken;
    int total;
    int waited;
    int dones;
    bit done_error;
    bit presenting;
    bit stopping;
    bit stop_hold;
    bit error_seen;
    longint t0;
    ok = 1'b1;
    err_at = first_error(start, len);
    total = (len + 31) / 32;
    taken = 0;
    waited = 0;
    dones = 0;
    done_error = 1'b0;
    presenting = 1'b0;
    stopping = 1'b0;
    stop_hold = ($urandom_range(1) == 0);
    error_seen = 1'b0;
    data = new[len];
    foreach (data[i]) data[i] = 8'($urandom);
    for (int i = 0; i < len; i++) begin
      tb_dma.shadow[start+i] = data[i];
      tb_dma.known[start+i]  = (err_at < 0 && abort_after < 0 && abort_wait < 0 && stop_after < 0);
    end
    port.req_valid <= 1'b1;
    port.req_addr  <= Base + 48'(start);
    port.req_len   <= XferLenWidth'(len);
    do begin
      @(posedge clk);
      if (stop_traffic) return;
    end while (!port.req_ready);
    t0 = tb_dma.cycle;
    port.req_valid <= 1'b0;
    // One write per signal and cycle: the abort, then the next beat
    forever begin
      if (dones == 0 && ((abort_after >= 0 && taken >= abort_after)
                         || (abort_wait >= 0 && waited >= abort_wait))) begin
        port.abort <= 1'b1;
        port.dat_valid <= 1'b0;
        @(posedge clk);
        port.abort <= 1'b0;
        @(posedge clk);
        if (port.busy || port.done) begin
          fail($sformatf("wr %s: busy or done after abort", Name));
          ok = 1'b0;
        end
        break;
      end
      if (!stopping && dones == 0 && ((stop_after >= 0 && taken >= stop_after)
                                      || (stop_on_error && error_seen))) begin
        port.stop <= 1'b1;
        port.dat_valid <= 1'b0;
        stopping   = 1'b1;
        presenting = 1'b0;
      end else if (!stop_hold || dones > 0) begin
        port.stop <= 1'b0;
      end
      if (!presenting && !stopping) begin
        if (taken < total && $urandom_range(99) < valid_pct) begin
          int count;
          logic [AxiDataWidth-1:0] beat;
          count = (len - taken * 32 > 32) ? 32 : len - taken * 32;
          beat  = {8{$urandom}};
          for (int b = 0; b < count; b++) beat[8*b+:8] = data[taken*32+b];
          port.dat_valid <= 1'b1;
          port.dat_data  <= beat;
          port.dat_count <= BeatCountWidth'(count);
          port.dat_last  <= (taken == total - 1);
          presenting = 1'b1;
        end else begin
          port.dat_valid <= 1'b0;
        end
      end
      @(posedge clk);
      if (stop_traffic) return;
      if (++waited > RequestTimeout + tb_dma.u_mem.hold_cycles) begin
        fail($sformatf(
             "wr %s: request at %0h len %0d timed out, taken %0d of %0d, dones %0d",
             Name,
             start,
             len,
             taken,
             total,
             dones
             ));
        ok = 1'b0;
        break;
      end
      if (port.error) error_seen = 1'b1;
      if (port.done) begin
        dones++;
        done_error = port.done_error;
      end
      if (port.dat_valid && port.dat_ready) begin
        taken++;
        presenting = 1'b0;
      end
      if ((taken == total || stopping) && dones > 0) break;
    end
    port.dat_valid <= 1'b0;
    port.stop <= 1'b0;
    took = tb_dma.cycle - t0;
    if (abort_after < 0 && abort_wait < 0 && ok) begin
      if (dones != 1 || (stop_after < 0 && done_error != (err_at >= 0))
          || (err_at < 0 && done_error) || error_seen != done_error) begin
        fail($sformatf(
             "wr %s: request at %0h len %0d done %0d error %0b seen %0b, expected error %0b",
             Name,
             start,
             len,
             dones,
             done_error,
             error_seen,
             err_at >= 0
             ));
        ok = 1'b0;
      end
      repeat (2) begin
        @(posedge clk);
        if (port.done) begin
          fail($sformatf("wr %s: second done", Name));
          ok = 1'b0;
        end
      end
      if (!check_image(start - GuardBytes, len + 2 * GuardBytes, $sformatf("wr %s", Name))) begin
        ok = 1'b0;
      end
    end
  endtask

  // A request offered for some cycles while the client refuses it, then withdrawn
  task automatic offer_refused(int start, int len, int cycles, output bit ok);
    ok = 1'b1;
    port.req_valid <= 1'b1;
    port.req_addr  <= Base + 48'(start);
    port.req_len   <= XferLenWidth'(len);
    repeat (cycles) begin
      @(posedge clk);
      if (port.req_ready || port.busy || !port.abandoned) begin
        fail($sformatf(
             "wr %s: refused request ready %0b busy %0b abandoned %0b",
             Name,
             port.req_ready,
             port.busy,
             port.abandoned
             ));
        ok = 1'b0;
      end
    end
    port.req_valid <= 1'b0;
  endtask

  task automatic traffic(int requests);
    int kind;
    int len;
    int start;
    int abort_after;
    int stop_after;
    bit ok;
    longint took;
    for (int n = 0; n < requests && !stop_traffic; n++) begin
      kind = urange(0, 99);
      len  = pick_len();
      if (kind < 10) begin
        if (err_cursor + len + 128 > (Client + 1) * RegionBytes + WrRegionBase) begin
          err_cursor = WrRegionBase + Client * RegionBytes + ErrZoneStart;
        end
        start = err_cursor + urange(0, 63);
        err_cursor = start + len + urange(0, 63);
      end else begin
        if (cursor + len + 128 > WrRegionBase + Client * RegionBytes + ErrZoneStart) begin
          cursor = WrRegionBase + Client * RegionBytes;
        end
        start  = cursor + urange(0, 63);
        cursor = start + len + urange(0, 63);
      end
      abort_after = (kind >= 10 && kind < 22) ? urange(0, (len + 31) / 32) : -1;
      stop_after  = (kind >= 22 && kind < 30) ? urange(0, (len + 31) / 32) : -1;
      do_write(start, len, abort_after, -1, (urange(0, 3) == 0) ? 100 : urange(30, 100), ok, took,
               stop_after, (kind < 10) && (urange(0, 1) == 0));
      if (stop_traffic) break;
      if (ok) passed++;
    end
  endtask

  task automatic clear();
    port.req_valid <= 1'b0;
    port.dat_valid <= 1'b0;
    port.abort <= 1'b0;
    port.stop <= 1'b0;
  endtask

  initial begin
    cursor = WrRegionBase + Client * RegionBytes;
    err_cursor = WrRegionBase + Client * RegionBytes + ErrZoneStart;
  end
endmodule

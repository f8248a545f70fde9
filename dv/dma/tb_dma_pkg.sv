// Layout, limits and score of the DMA testbench
package tb_dma_pkg;
  localparam int MemBytes = 1 << 23;
  localparam logic [47:0] Base = 48'h5a_0000_0000;
  localparam int RegionBytes = 1 << 19;
  localparam int ErrZoneStart = RegionBytes - (1 << 16);
  localparam int ErrSpacing = 1024;
  localparam int WrRegionBase = 4 * RegionBytes;
  localparam longint MaxCycles = 2_000_000;
  localparam int RequestTimeout = 40_000;
  localparam int GuardBytes = 64;

  int passed = 0;
  int failed = 0;
  bit stop_traffic = 1'b0;

  function automatic void fail(string msg);
    failed++;
    $display("FAIL %s", msg);
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic int pick_len();
    int r;
    r = urange(0, 99);
    if (r < 35) return urange(1, 64);
    if (r < 75) return urange(65, 1024);
    if (r < 95) return urange(1025, 4096);
    return urange(4097, 12288);
  endfunction
endpackage

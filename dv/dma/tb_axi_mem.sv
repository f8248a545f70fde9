// AXI4 slave memory for the DMA testbench: random latency and backpressure,
// responses out of order across IDs, error granules, a held address window and
// held IDs
module tb_axi_mem #(
    parameter int MemBytes = 1 << 22,
    parameter logic [47:0] Base = 48'h5a_0000_0000
) (
    input logic clk,
    input logic rst_n,
    wk_axi_if.slave axi
);
  import wk_pkg::*;

  typedef struct {
    int id;
    longint addr;
    int len;
    int beat;
    longint due;
  } burst_t;

  typedef struct {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic last;
  } wbeat_t;

  typedef struct {
    int id;
    logic [1:0] resp;
    longint due;
  } bresp_t;

  // Memory image and error granules of 32 bytes (0 none, else the response)
  logic [7:0] mem[MemBytes];
  logic [1:0] granule_err[MemBytes/32];

  // Knobs
  int lat_min = 1;
  int lat_max = 100;
  int ar_ready_pct = 80;
  int aw_ready_pct = 80;
  int w_ready_pct = 80;
  int r_valid_pct = 80;
  int b_valid_pct = 80;
  longint hold_lo = -1;
  longint hold_hi = -1;
  int hold_cycles = 0;
  bit hold_id[16];

  // Statistics and model-side faults
  int protocol_errors = 0;
  longint r_beats = 0;
  longint cycle = 0;

  burst_t reads[$];
  burst_t writes[$];
  wbeat_t wbeats[$];
  bresp_t bresps[$];
  int r_pick;
  int b_pick;

  function automatic longint latency(longint addr);
    if (addr >= hold_lo && addr < hold_hi) begin
      return longint'(hold_cycles);
    end
    return longint'(lat_min + int'($urandom_range(lat_max - lat_min)));
  endfunction

  function automatic longint offset(logic [47:0] addr);
    return longint'(addr - Base);
  endfunction

  function automatic logic [1:0] beat_resp(longint addr);
    if (addr < 0 || addr + 32 > longint'(MemBytes)) begin
      return AxiRespDecErr;
    end
    return granule_err[addr/32];
  endfunction

  // Oldest burst of each ID that is due, chosen at random
  function automatic int pick_read();
    int candidates[$];
    bit seen[16];
    foreach (reads[i]) begin
      if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1'b1;
        if (reads[i].due <= cycle && !hold_id[reads[i].id]) begin
          candidates.push_back(i);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int pick_resp();
    int candidates[$];
    bit seen[16];
    foreach (bresps[i]) begin
      if (!seen[bresps[i].id]) begin
        seen[bresps[i].id] = 1'b1;
        if (bresps[i].due <= cycle && !hold_id[bresps[i].id]) begin
          candidates.push_back(i);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task automatic drive_r(int index);
    longint addr;
    logic [AxiDataWidth-1:0] data;
    logic [1:0] resp;
    addr = reads[index].addr + longint'(reads[index].beat) * 32;
    resp = beat_resp(addr);
    data = '0;
    if (resp == AxiRespOkay) begin
      for (int b = 0; b < 32; b++) begin
        data[8*b+:8] = mem[addr+b];
      end
    end else begin
      data = {8{$urandom}};
    end
    axi.rvalid <= 1'b1;
    axi.rid <= AxiIdWidth'(reads[index].id);
    axi.rdata <= data;
    axi.rresp <= resp;
    axi.rlast <= (reads[index].beat == reads[index].len);
    r_pick = index;
  endtask

  // Apply buffered W beats to the oldest write bursts
  task automatic retire_wbeats();
    while (writes.size() > 0 && wbeats.size() > 0) begin
      wbeat_t w;
      longint addr;
      logic [1:0] resp;
      w = wbeats.pop_front();
      addr = writes[0].addr + longint'(writes[0].beat) * 32;
      resp = beat_resp(addr);
      if (resp == AxiRespOkay) begin
        for (int b = 0; b < 32; b++) begin
          if (w.strb[b]) begin
            mem[addr+b] = w.data[8*b+:8];
          end
        end
      end
      if (w.last != (writes[0].beat == writes[0].len)) begin
        protocol_errors++;
        $display("%t tb_axi_mem: WLAST %0b on beat %0d of %0d", $time, w.last, writes[0].beat,
                 writes[0].len + 1);
      end
      if (resp != AxiRespOkay) begin
        writes[0].due = -1;
      end
      if (writes[0].beat == writes[0].len) begin
        bresp_t b;
        b.id   = writes[0].id;
        b.resp = (writes[0].due < 0) ? AxiRespSlvErr : AxiRespOkay;
        if (b.resp != AxiRespOkay) begin
          for (int k = 0; k <= writes[0].len; k++) begin
            logic [1:0] kind;
            kind = beat_resp(writes[0].addr + longint'(k) * 32);
            if (kind != AxiRespOkay) begin
              b.resp = kind;
            end
          end
        end
        b.due = cycle + latency(writes[0].addr);
        bresps.push_back(b);
        void'(writes.pop_front());
      end else begin
        writes[0].beat++;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      bresps.delete();
      axi.arready <= 1'b0;
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.rvalid  <= 1'b0;
      axi.bvalid  <= 1'b0;
      r_pick = -1;
      b_pick = -1;
    end else begin
      cycle++;

      // Address channels
      if (axi.arvalid && axi.arready) begin
        burst_t r;
        r.id   = int'(axi.arid);
        r.addr = offset(axi.araddr);
        r.len  = int'(axi.arlen);
        r.beat = 0;
        r.due  = cycle + latency(r.addr);
        reads.push_back(r);
      end
      if (axi.awvalid && axi.awready) begin
        burst_t w;
        w.id   = int'(axi.awid);
        w.addr = offset(axi.awaddr);
        w.len  = int'(axi.awlen);
        w.beat = 0;
        w.due  = 0;
        writes.push_back(w);
      end
      if (axi.wvalid && axi.wready) begin
        wbeat_t w;
        w.data = axi.wdata;
        w.strb = axi.wstrb;
        w.last = axi.wlast;
        wbeats.push_back(w);
      end
      retire_wbeats();
      axi.arready <= ($urandom_range(99) < ar_ready_pct);
      axi.awready <= ($urandom_range(99) < aw_ready_pct);
      axi.wready  <= ($urandom_range(99) < w_ready_pct);

      // R channel
      if (axi.rvalid && axi.rready) begin
        r_beats++;
        if (reads[r_pick].beat == reads[r_pick].len) begin
          reads.delete(r_pick);
        end else begin
          reads[r_pick].beat++;
        end
        r_pick = -1;
      end
      if (r_pick < 0) begin
        int index;
        index = pick_read();
        if (index >= 0 && $urandom_range(99) < r_valid_pct) begin
          drive_r(index);
        end else begin
          axi.rvalid <= 1'b0;
        end
      end

      // B channel
      if (axi.bvalid && axi.bready) begin
        bresps.delete(b_pick);
        b_pick = -1;
      end
      if (b_pick < 0) begin
        int index;
        index = pick_resp();
        if (index >= 0 && $urandom_range(99) < b_valid_pct) begin
          axi.bvalid <= 1'b1;
          axi.bid <= AxiIdWidth'(bresps[index].id);
          axi.bresp <= bresps[index].resp;
          b_pick = index;
        end else begin
          axi.bvalid <= 1'b0;
        end
      end
    end
  end
endmodule

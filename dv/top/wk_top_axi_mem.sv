// AXI4 slave memory model over the sparse memory of wk_top_pkg
module wk_top_axi_mem
  import wk_pkg::*;
  import wk_top_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   awvalid,
    output logic                   awready,
    input  logic  [AxiIdWidth-1:0] awid,
    input  addr_t                  awaddr,
    input  logic  [           7:0] awlen,
    input  logic                   wvalid,
    output logic                   wready,
    input  line_t                  wdata,
    input  strb_t                  wstrb,
    input  logic                   wlast,
    output logic                   bvalid,
    input  logic                   bready,
    output logic  [AxiIdWidth-1:0] bid,
    output logic  [           1:0] bresp,

    input  logic                   arvalid,
    output logic                   arready,
    input  logic  [AxiIdWidth-1:0] arid,
    input  addr_t                  araddr,
    input  logic  [           7:0] arlen,
    output logic                   rvalid,
    input  logic                   rready,
    output logic  [AxiIdWidth-1:0] rid,
    output line_t                  rdata,
    output logic  [           1:0] rresp,
    output logic                   rlast
);

  localparam int NumIds = 2 ** AxiIdWidth;

  typedef struct {
    addr_t addr;
    int len;
    logic [1:0] resp;
    longint unsigned ready;
    int gate;
    int log;
    int seen;
  } burst_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    addr_t addr;
    int len;
    int beats;
    logic [1:0] resp;
    int hold;
    int rule;
    int gate;
    int mark;
    int log;
    int seen;
    longint unsigned issued;
    longint unsigned accepted;
  } write_t;

  typedef struct {
    line_t data;
    strb_t strb;
    logic  last;
  } beat_t;

  burst_t read_queue[NumIds][$];
  burst_t resp_queue[NumIds][$];
  write_t aw_queue[$];
  beat_t w_early[$];

  // +trace_writes=1 prints every write response
  int trace_writes;
  initial if (!$value$plusargs("trace_writes=%d", trace_writes)) trace_writes = 0;

  logic r_busy;
  logic [AxiIdWidth-1:0] r_id;
  int r_beats[NumIds];
  logic b_busy;
  logic [AxiIdWidth-1:0] b_id;

  // First cycle of AWVALID for the address on the channel, 0 when none waits
  longint unsigned aw_valid_since;

  function automatic int latency(int mean);
    if (mean <= 1) return 1;
    return $urandom_range(mean / 2, mean + mean / 2);
  endfunction

  function automatic bit pass(int pct);
    return $urandom_range(99) >= pct;
  endfunction

  // Applies fault rules to a new burst: its response, or a hold and the rule that set it, or
  // the rule that keeps it until released, and the watch rule that picked it
  function automatic void apply_faults(bit is_write, int id, addr_t addr, int len,
                                       inout logic [1:0] resp, inout int hold, inout int rule,
                                       inout int gate, inout int mark);
    foreach (faults[i]) begin
      if (faults[i].selects(is_write, id, addr, len)) begin
        faults[i].count++;
        if (faults[i].nth == 0 || faults[i].count == faults[i].nth) begin
          if (faults[i].watch) begin
            mark = i;
          end else if (faults[i].until_release) begin
            gate = i;
            faults[i].held_id = id;
          end else if (faults[i].hold > 0) begin
            hold = faults[i].hold;
            rule = i;
            faults[i].held_id = id;
          end else begin
            resp = faults[i].resp;
          end
        end
      end
    end
  endfunction

  // A response may go out once its time has come and no rule keeps it
  function automatic bit due(burst_t b);
    return b.ready <= cycle && (b.gate < 0 || faults[b.gate].released);
  endfunction

  // The rules of a burst that has just been taken whole
  function automatic void note_taken(int rule, int gate, int mark);
    if (rule >= 0) faults[rule].note_taken();
    if (gate >= 0) faults[gate].note_taken();
    if (mark >= 0) faults[mark].note_taken();
  endfunction

  // Holds that wait for other bursts end in the cycle after the last of those was taken
  function automatic void release_triggered();
    foreach (faults[i]) begin
      if (faults[i].until_release && !faults[i].released && faults[i].triggered())
        faults[i].release_hold();
    end
  endfunction

  function automatic longint unsigned reorder_wait();
    if (!reorder || reorder_delay <= 0) return 0;
    return longint'($urandom_range(reorder_delay));
  endfunction

  // Outstanding bursts of every client but the completion writer and the descriptor fetch
  function automatic void check_reserved();
    int reads = 0;
    int writes = 0;
    for (int i = 2; i < NumIds; i++) reads += read_queue[i].size();
    for (int i = 2; i < NumIds; i++) writes += resp_queue[i].size();
    foreach (aw_queue[i]) if (aw_queue[i].id >= 2) writes++;
    if (reads > reserve_max_reads) reserve_max_reads = reads;
    if (writes > reserve_max_writes) reserve_max_writes = writes;
    if (reads > MaxReadsOutstanding - 1 || writes > MaxWritesOutstanding - 1) begin
      if (reserve_overruns < 4) begin
        $display("[%0d] ERROR %0d read and %0d write bursts outstanding outside the reserved IDs",
                 cycle, reads, writes);
      end
      reserve_overruns++;
      check_errors++;
    end
  endfunction

  // A write rule with a negative nth paces the B responses of its range, each at least hold
  // cycles after the one before, as a slow target would. The client sees a response every hold
  // cycles at worst, so a hold under the watchdog window slows a job without stopping it.
  function automatic longint unsigned paced(addr_t addr, int len, longint unsigned ready);
    foreach (faults[i]) begin
      if (faults[i].is_write && faults[i].nth < 0 && faults[i].touches(addr, len)) begin
        if (faults[i].release_cycle != 0 &&
            ready < faults[i].release_cycle + longint'(faults[i].hold))
          ready = faults[i].release_cycle + longint'(faults[i].hold);
        faults[i].release_cycle = ready;
      end
    end
    return ready;
  endfunction

  function automatic void note_beat(bit is_write, addr_t addr, int len, logic [1:0] resp,
                                    bit first);
    foreach (faults[i]) begin
      if (faults[i].is_write == is_write && faults[i].touches(addr, len)) begin
        faults[i].beat_cycles.push_back(cycle);
        if (first && resp != AxiRespOkay && faults[i].hold == 0 && resp == faults[i].resp &&
            !faults[i].fired) begin
          faults[i].fired = 1'b1;
          faults[i].fire_cycle = cycle;
        end
      end
    end
  endfunction

  function automatic void note_hold(int rule, longint unsigned start);
    if (rule >= 0 && !faults[rule].fired) begin
      faults[rule].fired = 1'b1;
      faults[rule].fire_cycle = start;
      if (!faults[rule].until_release)
        faults[rule].release_cycle = start + longint'(faults[rule].hold);
    end
  endfunction

  // A write burst whose B response has not been sent and that touches [lo, hi)
  function automatic bit write_open(addr_t lo, addr_t hi);
    foreach (aw_queue[i]) if (burst_touches(aw_queue[i].addr, aw_queue[i].len, lo, hi)) return 1'b1;
    for (int id = 0; id < NumIds; id++) begin
      foreach (resp_queue[id][i]) begin
        if (burst_touches(resp_queue[id][i].addr, resp_queue[id][i].len, lo, hi)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // HARQ records: no read while a write of the record is open, header after every payload
  // response
  function automatic void check_record_read(addr_t addr, int len);
    foreach (rec_lo[r]) begin
      if (burst_touches(addr, len, rec_lo[r], rec_hi[r]) && write_open(rec_lo[r], rec_hi[r])) begin
        $display("[%0d] ERROR record read at 0x%012h while a write of the record is open", cycle,
                 addr);
        check_errors++;
      end
    end
  endfunction

  function automatic void check_record_write(addr_t addr, int len);
    foreach (rec_lo[r]) begin
      if (burst_touches(
              addr, len, rec_lo[r], rec_lo[r] + SbHeaderBytes
          ) && write_open(
              rec_lo[r] + SbHeaderBytes, rec_hi[r]
          )) begin
        $display("[%0d] ERROR record header write at 0x%012h before every payload response", cycle,
                 addr);
        check_errors++;
      end
    end
  endfunction

  function automatic void snap_record(addr_t addr, int len);
    foreach (rec_lo[r]) begin
      if (burst_touches(addr, len, rec_lo[r], rec_lo[r] + SbHeaderBytes)) begin
        automatic wk_top_snap snap = new();
        snap.region = r;
        snap.cycle  = cycle;
        snap.bytes  = new[int'(rec_hi[r] - rec_lo[r])];
        foreach (snap.bytes[i]) snap.bytes[i] = mem_read_byte(rec_lo[r] + addr_t'(i));
        snaps.push_back(snap);
      end
    end
  endfunction

  // Writes one beat of the oldest open write burst
  function automatic void take_beat(beat_t beat);
    addr_t line_addr = (aw_queue[0].addr >> 5) + addr_t'(aw_queue[0].beats);
    if (aw_queue[0].resp == AxiRespOkay) begin
      line_t line = mem_line.exists(line_addr) ? mem_line[line_addr] : '0;
      strb_t written = mem_written.exists(line_addr) ? mem_written[line_addr] : '0;
      for (int b = 0; b < BeatBytes; b++) begin
        if (beat.strb[b]) line[b*8+:8] = beat.data[b*8+:8];
      end
      mem_line[line_addr] = line;
      mem_written[line_addr] = written | beat.strb;
    end
    if (aw_queue[0].log >= 0) log_strobes(aw_queue[0].log, line_addr, beat.strb);
    if (aw_queue[0].id <= CplIdLast && beat.strb[0]) begin
      record_issued(line_addr, aw_queue[0].issued, aw_queue[0].accepted, beat.data[31:0]);
    end
    if (beat.last != (aw_queue[0].beats == aw_queue[0].len)) begin
      $display("[%0d] ERROR WLAST %0b on beat %0d of a %0d-beat burst at 0x%012h", cycle,
               beat.last, aw_queue[0].beats, aw_queue[0].len + 1, aw_queue[0].addr);
      check_errors++;
    end
    aw_queue[0].beats++;
    if (aw_queue[0].beats > aw_queue[0].len) begin
      automatic burst_t b;
      if (aw_queue[0].log >= 0) soft_burst_done(aw_queue[0].log);
      note_taken(aw_queue[0].rule, aw_queue[0].gate, aw_queue[0].mark);
      b.addr  = aw_queue[0].addr;
      b.len   = aw_queue[0].len;
      b.resp  = aw_queue[0].resp;
      b.ready = paced(aw_queue[0].addr, aw_queue[0].len, cycle + longint'(latency(write_latency)));
      b.ready += reorder_wait();
      if (aw_queue[0].hold > 0) begin
        note_hold(aw_queue[0].rule, b.ready);
        b.ready += longint'(aw_queue[0].hold);
      end
      b.gate = aw_queue[0].gate;
      b.log  = aw_queue[0].log;
      b.seen = aw_queue[0].seen;
      if (b.gate >= 0) note_hold(b.gate, b.ready);
      resp_queue[aw_queue[0].id].push_back(b);
      void'(aw_queue.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (read_queue[i]) read_queue[i].delete();
      foreach (resp_queue[i]) resp_queue[i].delete();
      aw_queue.delete();
      w_early.delete();
      r_busy  = 1'b0;
      r_beats = '{default: 0};
      b_busy  = 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rlast <= 1'b0;
      rresp <= AxiRespOkay;
      bresp <= AxiRespOkay;
      rid <= '0;
      bid <= '0;
      rdata <= '0;
      aw_valid_since = 0;
    end else begin
      release_triggered();

      // Read requests
      if (arvalid && arready) begin
        automatic burst_t b;
        automatic int hold = 0;
        automatic int rule = -1;
        automatic int gate = -1;
        automatic int mark = -1;
        b.addr = araddr;
        b.len  = int'(arlen);
        b.resp = AxiRespOkay;
        apply_faults(1'b0, int'(arid), araddr, b.len, b.resp, hold, rule, gate, mark);
        note_taken(rule, gate, mark);
        check_record_read(araddr, b.len);
        b.ready = cycle + longint'(latency(read_latency));
        b.ready += reorder_wait();
        if (hold > 0) begin
          note_hold(rule, b.ready);
          b.ready += longint'(hold);
        end
        b.gate = gate;
        b.log  = -1;
        b.seen = -1;
        if (gate >= 0) note_hold(gate, b.ready);
        read_queue[arid].push_back(b);
        begin
          automatic bus_event_t event_record;
          event_record.cycle = cycle;
          event_record.addr  = araddr;
          event_record.len   = b.len;
          event_record.resp  = b.resp;
          event_record.id    = int'(arid);
          ar_events.push_back(event_record);
        end
      end
      arready <= pass(backpressure_pct);

      // Read data, in order within an ID and in any order across IDs. With reorder_interleave
      // the next beat may come from another ID.
      if (rvalid && rready) begin
        automatic burst_t head = read_queue[r_id][0];
        note_beat(1'b0, head.addr, head.len, head.resp, r_beats[r_id] == 0);
        if (r_beats[r_id] == head.len) begin
          void'(read_queue[r_id].pop_front());
          r_beats[r_id] = 0;
          r_busy = 1'b0;
        end else begin
          r_beats[r_id]++;
          if (reorder && reorder_interleave) r_busy = 1'b0;
        end
      end
      if (!rvalid || rready) begin
        if (!r_busy) begin
          automatic int ready_ids[$];
          for (int i = 0; i < NumIds; i++) begin
            if (read_queue[i].size() != 0 && due(read_queue[i][0])) ready_ids.push_back(i);
          end
          if (ready_ids.size() != 0) begin
            r_id   = AxiIdWidth'(ready_ids[$urandom_range(ready_ids.size()-1)]);
            r_busy = 1'b1;
          end
        end
        if (r_busy && pass(response_gap_pct)) begin
          automatic burst_t head = read_queue[r_id][0];
          automatic addr_t  line_addr = (head.addr >> 5) + addr_t'(r_beats[r_id]);
          rvalid <= 1'b1;
          rid <= r_id;
          rresp <= head.resp;
          rlast <= r_beats[r_id] == head.len;
          rdata <= (head.resp == AxiRespOkay && mem_line.exists(
              line_addr
          )) ? mem_line[line_addr] : '0;
        end else begin
          rvalid <= 1'b0;
        end
      end

      // Write requests and data, data possibly ahead of its address
      if (awvalid && aw_valid_since == 0) aw_valid_since = cycle;
      if (awvalid && awready) begin
        automatic write_t w;
        w.issued = aw_valid_since;
        w.accepted = cycle;
        aw_valid_since = 0;
        w.id = awid;
        w.addr = awaddr;
        w.len = int'(awlen);
        w.beats = 0;
        w.resp = AxiRespOkay;
        w.hold = 0;
        w.rule = -1;
        w.gate = -1;
        w.mark = -1;
        apply_faults(1'b1, int'(awid), awaddr, w.len, w.resp, w.hold, w.rule, w.gate, w.mark);
        check_record_write(awaddr, w.len);
        w.log = log_write(int'(awid), awaddr, w.len, w.resp);
        begin
          automatic wr_seen_t entry;
          entry.aw_cycle = cycle;
          entry.b_cycle = 0;
          entry.id = int'(awid);
          entry.addr = awaddr;
          entry.len = w.len;
          wr_seen.push_back(entry);
          w.seen = wr_seen.size() - 1;
        end
        aw_queue.push_back(w);
        begin
          automatic bus_event_t event_record;
          event_record.cycle = cycle;
          event_record.addr  = awaddr;
          event_record.len   = w.len;
          event_record.resp  = w.resp;
          event_record.id    = int'(awid);
          aw_events.push_back(event_record);
        end
        while (w_early.size() != 0 && aw_queue.size() != 0) take_beat(w_early.pop_front());
      end
      if (wvalid && wready) begin
        automatic beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        if (aw_queue.size() != 0) take_beat(beat);
        else w_early.push_back(beat);
      end
      awready <= pass(backpressure_pct);
      wready  <= pass(backpressure_pct);

      // Write responses
      if (bvalid && bready) begin
        automatic burst_t head = resp_queue[b_id][0];
        automatic bus_event_t event_record;
        event_record.cycle = cycle;
        event_record.addr  = head.addr;
        event_record.len   = head.len;
        event_record.resp  = head.resp;
        event_record.id    = int'(b_id);
        b_events.push_back(event_record);
        if (trace_writes != 0) begin
          $display("[%0d] B id %0d addr %012h len %0d resp %0d", cycle, b_id, head.addr, head.len,
                   head.resp);
        end
        note_beat(1'b1, head.addr, head.len, head.resp, 1'b1);
        if (head.log >= 0) wr_log[head.log].b_cycle = cycle;
        if (head.seen >= 0) wr_seen[head.seen].b_cycle = cycle;
        void'(resp_queue[b_id].pop_front());
        if (head.resp == AxiRespOkay) snap_record(head.addr, head.len);
        b_busy = 1'b0;
      end
      if (!bvalid || bready) begin
        if (!b_busy) begin
          automatic int ready_ids[$];
          for (int i = 0; i < NumIds; i++) begin
            if (resp_queue[i].size() != 0 && due(resp_queue[i][0])) ready_ids.push_back(i);
          end
          if (ready_ids.size() != 0) begin
            b_id   = AxiIdWidth'(ready_ids[$urandom_range(ready_ids.size()-1)]);
            b_busy = 1'b1;
          end
        end
        if (b_busy && pass(response_gap_pct)) begin
          bvalid <= 1'b1;
          bid <= b_id;
          bresp <= resp_queue[b_id][0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      if (check_reserve) check_reserved();
    end
  end

endmodule

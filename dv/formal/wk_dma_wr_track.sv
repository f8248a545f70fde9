// Write requests, bursts and responses of wk_dma, tracked from its ports.
// Every request takes a tag, and the client offers each byte as the low eight
// bits of its address with the tag folded into the top three, so the bytes of
// any 256 consecutive addresses of one request all differ. Bursts are kept in
// AW order from the cycle their address appears, W beats fill them in that
// order and a B response retires the oldest burst of its ID. A request is
// halted from the second cycle after its first error response and from the
// cycle after a stop, and no burst of it may appear on AW from then on.
module wk_dma_wr_track
  import wk_pkg::*;
#(
    parameter  int Entries       = MaxWritesOutstanding,
    localparam int TagWidth      = 3,
    localparam int LaneWidth     = $clog2(BeatBytes),
    localparam int BeatAddrWidth = AddrWidth - LaneWidth,
    localparam int FillWidth     = $clog2(Entries + 1),
    localparam int ClientWidth   = $clog2(NumWrClients)
) (
    input logic clk,
    input logic rst_n,

    // Write clients
    input logic [NumWrClients-1:0]                     req_valid,
    input logic [NumWrClients-1:0]                     req_ready,
    input logic [NumWrClients-1:0][     AddrWidth-1:0] req_addr,
    input logic [NumWrClients-1:0][  XferLenWidth-1:0] req_len,
    input logic [NumWrClients-1:0]                     abort,
    input logic [NumWrClients-1:0]                     stop,
    input logic [NumWrClients-1:0]                     dat_valid,
    input logic [NumWrClients-1:0]                     dat_ready,
    input logic [NumWrClients-1:0][BeatCountWidth-1:0] dat_count,
    input logic [NumWrClients-1:0]                     done,
    input logic [NumWrClients-1:0]                     done_error,
    input logic [NumWrClients-1:0]                     error,
    input logic [NumWrClients-1:0]                     axi_beat,
    input logic [AbandonWidth-1:0]                     abandoned,

    // AW, W and B channels
    input logic                    awvalid,
    input logic                    awready,
    input logic [  AxiIdWidth-1:0] awid,
    input logic [   AddrWidth-1:0] awaddr,
    input logic [             7:0] awlen,
    input logic                    wvalid,
    input logic                    wready,
    input logic [AxiDataWidth-1:0] wdata,
    input logic [AxiStrbWidth-1:0] wstrb,
    input logic                    wlast,
    input logic                    bvalid,
    input logic                    bready,
    input logic [  AxiIdWidth-1:0] bid,
    input logic [             1:0] bresp,

    // Bursts on the bus, oldest first
    output logic [  Entries-1:0]                 entry_valid,
    output logic [  Entries-1:0][AxiIdWidth-1:0] entry_id,
    output logic [  Entries-1:0][  TagWidth-1:0] entry_tag,
    output logic [  Entries-1:0]                 entry_aw_done,
    output logic [  Entries-1:0]                 entry_w_done,
    output logic [FillWidth-1:0]                 fill,

    // Requests and the next beat each client owes
    output logic [NumWrClients-1:0]                     live,
    output logic [NumWrClients-1:0][      TagWidth-1:0] tag,
    output logic [    TagWidth-1:0]                     next_tag,
    output logic                                        tag_free,
    output logic [NumWrClients-1:0]                     dat_open,
    output logic [NumWrClients-1:0][  AxiDataWidth-1:0] dat_expect,
    output logic [NumWrClients-1:0][BeatCountWidth-1:0] dat_count_expect,
    output logic [NumWrClients-1:0]                     dat_last_expect,
    output logic [NumWrClients-1:0][     AddrWidth-1:0] dat_addr,

    // Events and checks
    output logic                     aw_new,
    output logic                     aw_room,
    output logic                     aw_fresh,
    output logic                     aw_in_request,
    output logic                     aw_beside_stale,
    output logic                     aw_unhalted,
    output logic                     w_fire,
    output logic                     w_known,
    output logic [  ClientWidth-1:0] w_client,
    output logic [     TagWidth-1:0] w_tag,
    output logic [BeatAddrWidth-1:0] w_beat,
    output logic                     w_last_ok,
    output logic                     w_strb_ok,
    output logic                     w_bytes_ok,
    output logic                     w_stale,
    output logic                     b_fire,
    output logic                     b_known,
    output logic                     b_stale,
    output logic [ NumWrClients-1:0] done_ok,
    output logic [ NumWrClients-1:0] done_error_ok,
    output logic [ NumWrClients-1:0] axi_beat_ok,
    output logic [ NumWrClients-1:0] error_ok,
    output logic                     abandoned_ok,
    output logic [ NumWrClients-1:0] done_beside_stale,
    output logic [ NumWrClients-1:0] two_burst_done,
    output logic [ NumWrClients-1:0] error_done,
    output logic [ NumWrClients-1:0] stop_done
);
  localparam int EntryWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int BurstLenWidth = $clog2(MaxBurstBeats);
  localparam logic [TagWidth-1:0] LastTag = '1;

  // Byte contents of a tagged request
  function automatic logic [7:0] tagged_byte(input logic [TagWidth-1:0] byte_tag,
                                             input logic [AddrWidth-1:0] byte_addr);
    return {byte_addr[7:8-TagWidth] ^ byte_tag, byte_addr[7-TagWidth:0]};
  endfunction

  logic awvalid_q;
  logic awready_q;
  logic aw_fire;
  logic [ClientWidth-1:0] aw_client;
  logic [TagWidth-1:0] aw_tag;

  logic [NumWrClients-1:0] accept;
  logic [NumWrClients-1:0] dat_fire;
  logic [NumWrClients-1:0][AddrWidth-1:0] base;
  logic [NumWrClients-1:0][XferLenWidth-1:0] length;
  logic [NumWrClients-1:0][XferLenWidth-1:0] position;
  logic [NumWrClients-1:0][BeatAddrWidth-1:0] aw_next;
  logic [NumWrClients-1:0][BeatAddrWidth-1:0] end_beat;
  logic [NumWrClients-1:0] aborted_q;
  logic [NumWrClients-1:0] errored;
  logic [NumWrClients-1:0] errored_q;
  logic [NumWrClients-1:0] stopped;
  logic [NumWrClients-1:0][1:0] bursts;
  logic [NumWrClients-1:0] held;
  logic [NumWrClients-1:0] held_stale;

  logic [Entries-1:0][BeatAddrWidth-1:0] entry_beat;
  logic [Entries-1:0][7:0] entry_left;
  logic [Entries-1:0][AddrWidth-1:0] entry_first;
  logic [Entries-1:0][AddrWidth-1:0] entry_final;

  logic [EntryWidth-1:0] w_index;
  logic [EntryWidth-1:0] b_index;
  logic [ClientWidth-1:0] b_client;
  logic b_current;
  logic b_fire_q;
  logic [ClientWidth-1:0] b_client_q;
  logic [TagWidth-1:0] b_tag_q;

  assign accept   = req_valid & req_ready;
  assign dat_fire = dat_valid & dat_ready;
  assign aw_fire  = awvalid && awready;
  assign w_fire   = wvalid && wready;
  assign b_fire   = bvalid && bready;

  // A new AW is one that was not on the bus in the previous cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      awready_q <= 1'b0;
    end else begin
      awvalid_q <= awvalid;
      awready_q <= awready;
    end
  end

  // The burst was granted in the previous cycle, when its client could not
  // take a new request, so the client's tag is still that of the burst
  assign aw_new = awvalid && (!awvalid_q || awready_q);
  assign aw_client = awid[ClientWidth:1];
  assign aw_tag = tag[aw_client];

  // Oldest burst still owed W beats, oldest burst of the returned ID
  always_comb begin
    w_known = 1'b0;
    w_index = '0;
    b_known = 1'b0;
    b_index = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (entry_valid[entry] && !entry_w_done[entry]) begin
        w_known = 1'b1;
        w_index = EntryWidth'(unsigned'(entry));
      end
      if (entry_valid[entry] && entry_id[entry] == bid) begin
        b_known = 1'b1;
        b_index = EntryWidth'(unsigned'(entry));
      end
    end
  end

  assign w_client  = entry_id[w_index][ClientWidth:1];
  assign w_tag     = entry_tag[w_index];
  assign w_beat    = entry_beat[w_index];
  assign w_last_ok = w_known && (wlast == (entry_left[w_index] == '0));
  assign w_stale   = w_known && !(live[w_client] && entry_tag[w_index] == tag[w_client]);
  assign b_client  = bid[ClientWidth:1];
  assign b_current = b_known && live[b_client] && entry_tag[b_index] == tag[b_client];
  assign b_stale   = b_known && !b_current;

  // Strobes and bytes of a W beat against its burst
  always_comb begin
    w_strb_ok  = w_known;
    w_bytes_ok = w_known;
    for (int lane = 0; lane < BeatBytes; lane++) begin
      logic [AddrWidth-1:0] byte_addr;
      logic in_range;
      byte_addr = {entry_beat[w_index], LaneWidth'(unsigned'(lane))};
      in_range  = (byte_addr >= entry_first[w_index]) && (byte_addr <= entry_final[w_index]);
      if (wstrb[lane] != in_range) begin
        w_strb_ok = 1'b0;
      end
      if (in_range && wdata[8*lane+:8] != tagged_byte(entry_tag[w_index], byte_addr)) begin
        w_bytes_ok = 1'b0;
      end
    end
  end

  // Burst table: a B response removes its burst, a new AW goes behind the rest
  logic [Entries-1:0] valid_next;
  logic [Entries-1:0][AxiIdWidth-1:0] id_next;
  logic [Entries-1:0][TagWidth-1:0] tag_next;
  logic [Entries-1:0] aw_done_next;
  logic [Entries-1:0] w_done_next;
  logic [Entries-1:0][BeatAddrWidth-1:0] beat_next;
  logic [Entries-1:0][7:0] left_next;
  logic [Entries-1:0][AddrWidth-1:0] first_next;
  logic [Entries-1:0][AddrWidth-1:0] final_next;
  logic [FillWidth-1:0] fill_kept;
  logic [FillWidth-1:0] fill_next;

  always_comb begin
    valid_next = entry_valid;
    id_next = entry_id;
    tag_next = entry_tag;
    aw_done_next = entry_aw_done;
    w_done_next = entry_w_done;
    beat_next = entry_beat;
    left_next = entry_left;
    first_next = entry_first;
    final_next = entry_final;
    fill_kept = fill;

    if (w_fire && w_known) begin
      beat_next[w_index] = entry_beat[w_index] + 1'b1;
      left_next[w_index] = entry_left[w_index] - 1'b1;
      if (entry_left[w_index] == '0) begin
        w_done_next[w_index] = 1'b1;
      end
    end

    if (b_fire && b_known) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (entry >= int'(b_index)) begin
          if (entry + 1 < Entries) begin
            valid_next[entry] = valid_next[entry+1];
            id_next[entry] = id_next[entry+1];
            tag_next[entry] = tag_next[entry+1];
            aw_done_next[entry] = aw_done_next[entry+1];
            w_done_next[entry] = w_done_next[entry+1];
            beat_next[entry] = beat_next[entry+1];
            left_next[entry] = left_next[entry+1];
            first_next[entry] = first_next[entry+1];
            final_next[entry] = final_next[entry+1];
          end else begin
            valid_next[entry] = 1'b0;
          end
        end
      end
      fill_kept = fill - 1'b1;
    end

    // Only one AW waits for its handshake, and every older one has had it
    if (aw_fire) begin
      aw_done_next = '1;
    end

    fill_next = fill_kept;
    if (aw_new && fill_kept != FillWidth'(Entries)) begin
      valid_next[EntryWidth'(fill_kept)] = 1'b1;
      id_next[EntryWidth'(fill_kept)] = awid;
      tag_next[EntryWidth'(fill_kept)] = aw_tag;
      aw_done_next[EntryWidth'(fill_kept)] = aw_fire;
      w_done_next[EntryWidth'(fill_kept)] = 1'b0;
      beat_next[EntryWidth'(fill_kept)] = awaddr[AddrWidth-1:LaneWidth];
      left_next[EntryWidth'(fill_kept)] = awlen;
      first_next[EntryWidth'(fill_kept)] = base[aw_client];
      final_next[EntryWidth'(fill_kept)] = base[aw_client] + AddrWidth'(length[aw_client]) - 1'b1;
      fill_next = fill_kept + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_id <= '0;
      entry_tag <= '0;
      entry_aw_done <= '0;
      entry_w_done <= '0;
      entry_beat <= '0;
      entry_left <= '0;
      entry_first <= '0;
      entry_final <= '0;
      fill <= '0;
    end else begin
      entry_valid <= valid_next;
      entry_id <= id_next;
      entry_tag <= tag_next;
      entry_aw_done <= aw_done_next;
      entry_w_done <= w_done_next;
      entry_beat <= beat_next;
      entry_left <= left_next;
      entry_first <= first_next;
      entry_final <= final_next;
      fill <= fill_next;
    end
  end

  // A new burst needs a free place in the table, never shares its ID with a
  // burst of an earlier request, and continues its request's address range
  always_comb begin
    logic [BurstLenWidth:0] block_end;
    aw_room = (fill_kept != FillWidth'(Entries));
    aw_fresh = 1'b1;
    aw_beside_stale = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && entry_tag[entry] != aw_tag) begin
        if (entry_id[entry] == awid) begin
          aw_fresh = 1'b0;
        end
        if (entry_id[entry][ClientWidth:1] == aw_client) begin
          aw_beside_stale = 1'b1;
        end
      end
    end
    block_end = (BurstLenWidth + 1)'(awaddr[LaneWidth+:BurstLenWidth])
        + (BurstLenWidth + 1)'(awlen);
    aw_unhalted = !(live[aw_client] && (errored_q[aw_client] || stopped[aw_client]));
    aw_in_request = (live[aw_client] || aborted_q[aw_client])
        && (awaddr[LaneWidth-1:0] == '0)
        && (awaddr[AddrWidth-1:LaneWidth] == aw_next[aw_client])
        && (awlen < 8'(MaxBurstBeats)) && (block_end < (BurstLenWidth + 1)'(MaxBurstBeats))
        && (awaddr[AddrWidth-1:LaneWidth] + BeatAddrWidth'(awlen) <= end_beat[aw_client]);
  end

  // Tags go round 1 to 7, and a tag is taken again only once nothing holds it
  always_comb begin
    tag_free = 1'b1;
    for (int client = 0; client < NumWrClients; client++) begin
      if (tag[client] == next_tag) begin
        tag_free = 1'b0;
      end
    end
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && entry_tag[entry] == next_tag) begin
        tag_free = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_tag <= TagWidth'(1);
    end else if (accept != '0 || !tag_free) begin
      next_tag <= (next_tag == LastTag) ? TagWidth'(1) : next_tag + 1'b1;
    end
  end

  // Requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      tag <= '0;
      base <= '0;
      length <= '0;
      position <= '0;
      aw_next <= '0;
      aborted_q <= '0;
      errored <= '0;
      errored_q <= '0;
      stopped <= '0;
      bursts <= '0;
    end else begin
      for (int client = 0; client < NumWrClients; client++) begin
        aborted_q[client] <= abort[client] && live[client];
        if (accept[client]) begin
          live[client] <= 1'b1;
          tag[client] <= next_tag;
          base[client] <= req_addr[client];
          length[client] <= req_len[client];
          position[client] <= '0;
          aw_next[client] <= req_addr[client][AddrWidth-1:LaneWidth];
          errored[client] <= 1'b0;
          errored_q[client] <= 1'b0;
          stopped[client] <= 1'b0;
          bursts[client] <= '0;
        end else begin
          errored_q[client] <= errored[client];
          if (stop[client] && live[client]) begin
            stopped[client] <= 1'b1;
          end
          if (abort[client] || done[client]) begin
            live[client] <= 1'b0;
          end
          if (dat_fire[client]) begin
            position[client] <= position[client] + XferLenWidth'(dat_count[client]);
          end
          if (aw_new && int'(aw_client) == client) begin
            aw_next[client] <= aw_next[client] + BeatAddrWidth'(awlen) + 1'b1;
            if (bursts[client] != 2'd3) begin
              bursts[client] <= bursts[client] + 1'b1;
            end
          end
          if (b_fire && b_current && bresp[1] && int'(b_client) == client) begin
            errored[client] <= 1'b1;
          end
        end
      end
    end
  end

  // Abandoned bursts: those of aborted requests in the table, plus the one
  // whose AW appears now and the one answered in the previous cycle, which
  // the DMA still counts. The DMA's count lags by one cycle.
  logic [AbandonWidth-1:0] abandoned_now;
  logic [AbandonWidth-1:0] abandoned_expect;

  always_comb begin
    abandoned_now = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && !(live[entry_id[entry][ClientWidth:1]]
          && entry_tag[entry] == tag[entry_id[entry][ClientWidth:1]])) begin
        abandoned_now = abandoned_now + 1'b1;
      end
    end
    if (aw_new && !live[aw_client]) begin
      abandoned_now = abandoned_now + 1'b1;
    end
    if (b_fire_q && !(live[b_client_q] && b_tag_q == tag[b_client_q])) begin
      abandoned_now = abandoned_now + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abandoned_expect <= '0;
    end else begin
      abandoned_expect <= abandoned_now;
    end
  end

  assign abandoned_ok = (abandoned == abandoned_expect);

  // The last response seen, for the client's beat flag one cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_fire_q <= 1'b0;
      b_client_q <= '0;
      b_tag_q <= '0;
    end else begin
      b_fire_q <= b_fire && b_known;
      b_client_q <= b_client;
      b_tag_q <= entry_tag[b_index];
    end
  end

  // Next beat of each client, and what a client sees against what it is owed
  always_comb begin
    for (int client = 0; client < NumWrClients; client++) begin
      logic [XferLenWidth-1:0] left;
      left = length[client] - position[client];
      dat_addr[client] = base[client] + AddrWidth'(position[client]);
      end_beat[client] = (base[client] + AddrWidth'(length[client]) - 1'b1) >> LaneWidth;
      dat_open[client] = live[client] && (left != '0);
      dat_count_expect[client] = (left < XferLenWidth'(BeatBytes)) ? BeatCountWidth'(left)
          : BeatCountWidth'(BeatBytes);
      dat_last_expect[client] = (left <= XferLenWidth'(BeatBytes));
      for (int lane = 0; lane < BeatBytes; lane++) begin
        dat_expect[client][8*lane+:8] =
            tagged_byte(tag[client], dat_addr[client] + AddrWidth'(lane));
      end

      held[client] = 1'b0;
      held_stale[client] = 1'b0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (entry_valid[entry] && int'(entry_id[entry][ClientWidth:1]) == client) begin
          if (entry_tag[entry] == tag[client]) begin
            held[client] = 1'b1;
          end else begin
            held_stale[client] = 1'b1;
          end
        end
      end

      // Done only for a live request whose bursts all have their response,
      // once the stream is in or stopped, and without an error or a stop only
      // once every byte went out on AW
      done_ok[client] = live[client] && !held[client]
          && (stopped[client] || position[client] == length[client])
          && (errored[client] || stopped[client] || aw_next[client] == end_beat[client] + 1'b1);
      done_error_ok[client] = (done_error[client] == (done[client] && errored[client]));
      error_ok[client] = (error[client] == (live[client] && errored_q[client]));
      axi_beat_ok[client] = (axi_beat[client] == (b_fire_q && int'(b_client_q) == client
          && live[client] && b_tag_q == tag[client]));
      done_beside_stale[client] = done[client] && held_stale[client];
      two_burst_done[client] = done[client] && !done_error[client] && (bursts[client] >= 2'd2);
      error_done[client] = done[client] && done_error[client];
      stop_done[client] = done[client] && stopped[client] && (bursts[client] != '0);
    end
  end
endmodule

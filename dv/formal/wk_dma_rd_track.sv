// Read requests, bursts and returned bytes of wk_dma, tracked from its ports.
// Every request takes a tag, and every byte that the responder returns holds
// the tag of its burst's request and five bits of its byte address, from the
// one below the beat number up, so a client can check each byte it receives
// against the byte it expects next.
module wk_dma_rd_track
  import wk_pkg::*;
#(
    parameter  int Entries       = 4,
    localparam int TagWidth      = 3,
    localparam int LaneWidth     = $clog2(BeatBytes),
    localparam int BeatAddrWidth = AddrWidth - LaneWidth,
    localparam int EntryWidth    = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int FillWidth     = $clog2(Entries + 1)
) (
    input logic clk,
    input logic rst_n,

    // Read clients
    input logic [NumRdClients-1:0]                     req_valid,
    input logic [NumRdClients-1:0]                     req_ready,
    input logic [NumRdClients-1:0][     AddrWidth-1:0] req_addr,
    input logic [NumRdClients-1:0][  XferLenWidth-1:0] req_len,
    input logic [NumRdClients-1:0]                     abort,
    input logic [NumRdClients-1:0]                     dat_valid,
    input logic [NumRdClients-1:0]                     dat_ready,
    input logic [NumRdClients-1:0][  AxiDataWidth-1:0] dat_data,
    input logic [NumRdClients-1:0][BeatCountWidth-1:0] dat_count,
    input logic [NumRdClients-1:0]                     dat_last,
    input logic [NumRdClients-1:0]                     dat_error,

    // AR and R channels
    input logic                  arvalid,
    input logic                  arready,
    input logic [AxiIdWidth-1:0] arid,
    input logic [ AddrWidth-1:0] araddr,
    input logic [           7:0] arlen,
    input logic                  rvalid,
    input logic                  rready,
    input logic [AxiIdWidth-1:0] rid,
    input logic [           1:0] rresp,
    input logic                  rlast,

    // Bursts on the bus, oldest first
    output logic [  Entries-1:0]                    entry_valid,
    output logic [  Entries-1:0][   AxiIdWidth-1:0] entry_id,
    output logic [  Entries-1:0][BeatAddrWidth-1:0] entry_beat,
    output logic [  Entries-1:0][              7:0] entry_left,
    output logic [  Entries-1:0][     TagWidth-1:0] entry_tag,
    output logic [FillWidth-1:0]                    fill,

    // Requests
    output logic [NumRdClients-1:0]               live,
    output logic [NumRdClients-1:0][TagWidth-1:0] tag,
    output logic [    TagWidth-1:0]               next_tag,
    output logic                                  tag_free,

    // Events and checks
    output logic                    ar_new,
    output logic                    ar_fresh,
    output logic                    ar_beside_stale,
    output logic                    r_fire,
    output logic                    r_known,
    output logic                    r_last_ok,
    output logic                    r_stale,
    output logic [NumRdClients-1:0] dat_fire,
    output logic [NumRdClients-1:0] dat_in_request,
    output logic [NumRdClients-1:0] dat_bytes_ok,
    output logic [NumRdClients-1:0] dat_count_ok,
    output logic [NumRdClients-1:0] dat_error_ok,
    output logic [NumRdClients-1:0] two_burst_done
);
  localparam int ClientWidth = $clog2(NumRdClients);
  localparam logic [TagWidth-1:0] LastTag = '1;
  localparam int AddrBitLow = LaneWidth - 1;
  localparam int AddrBitHigh = AddrBitLow + 7 - TagWidth;
  localparam int BlockWidth = $clog2(BurstBytes);

  // Byte contents of a tagged request
  function automatic logic [7:0] tagged_byte(input logic [TagWidth-1:0] byte_tag,
                                             input logic [AddrWidth-1:0] byte_addr);
    return {byte_tag, byte_addr[AddrBitHigh:AddrBitLow]};
  endfunction

  logic arvalid_q;
  logic arready_q;
  logic [TagWidth-1:0] ar_tag_q;
  logic [TagWidth-1:0] ar_tag;
  logic [ClientWidth-1:0] ar_client;
  logic ar_fire;

  logic [NumRdClients-1:0] accept;
  logic [NumRdClients-1:0][AddrWidth-1:0] base;
  logic [NumRdClients-1:0][XferLenWidth-1:0] length;
  logic [NumRdClients-1:0][XferLenWidth-1:0] position;
  logic [NumRdClients-1:0] errored;
  logic [NumRdClients-1:0] crossed;

  logic [EntryWidth-1:0] r_index;
  logic [ClientWidth-1:0] r_client;
  logic r_error;

  assign accept  = req_valid & req_ready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;
  assign r_error = rresp[1];

  // A new AR is one that was not on the bus in the previous cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
      arready_q <= 1'b0;
      ar_tag_q  <= '0;
    end else begin
      arvalid_q <= arvalid;
      arready_q <= arready;
      ar_tag_q  <= ar_tag;
    end
  end

  assign ar_new = arvalid && (!arvalid_q || arready_q);
  assign ar_client = arid[ClientWidth:1];

  // The burst was granted in the previous cycle, and its client cannot have
  // taken a new request since, so the client's tag is still that of the burst
  assign ar_tag = ar_new ? tag[ar_client] : ar_tag_q;

  // The oldest burst of the returned ID
  always_comb begin
    r_known = 1'b0;
    r_index = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (entry_valid[entry] && entry_id[entry] == rid) begin
        r_known = 1'b1;
        r_index = EntryWidth'(unsigned'(entry));
      end
    end
  end

  assign r_client  = rid[ClientWidth:1];
  assign r_last_ok = r_known && (rlast == (entry_left[r_index] == '0));
  assign r_stale   = r_known && !(live[r_client] && entry_tag[r_index] == tag[r_client]);

  // Burst table: a returned last beat removes its entry, a new AR goes behind the rest
  logic [Entries-1:0] valid_next;
  logic [Entries-1:0][AxiIdWidth-1:0] id_next;
  logic [Entries-1:0][BeatAddrWidth-1:0] beat_next;
  logic [Entries-1:0][7:0] left_next;
  logic [Entries-1:0][TagWidth-1:0] tag_next;
  logic [FillWidth-1:0] fill_next;
  logic [FillWidth-1:0] fill_kept;

  always_comb begin
    valid_next = entry_valid;
    id_next = entry_id;
    beat_next = entry_beat;
    left_next = entry_left;
    tag_next = entry_tag;
    fill_kept = fill;

    if (r_fire && r_known && !rlast) begin
      beat_next[r_index] = entry_beat[r_index] + 1'b1;
      left_next[r_index] = entry_left[r_index] - 1'b1;
    end

    if (r_fire && r_known && rlast) begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (entry >= int'(r_index)) begin
          if (entry + 1 < Entries) begin
            valid_next[entry] = entry_valid[entry+1];
            id_next[entry] = entry_id[entry+1];
            beat_next[entry] = entry_beat[entry+1];
            left_next[entry] = entry_left[entry+1];
            tag_next[entry] = entry_tag[entry+1];
          end else begin
            valid_next[entry] = 1'b0;
          end
        end
      end
      fill_kept = fill - 1'b1;
    end

    fill_next = fill_kept;
    if (ar_fire && fill_kept != FillWidth'(Entries)) begin
      valid_next[EntryWidth'(fill_kept)] = 1'b1;
      id_next[EntryWidth'(fill_kept)] = arid;
      beat_next[EntryWidth'(fill_kept)] = araddr[AddrWidth-1:LaneWidth];
      left_next[EntryWidth'(fill_kept)] = arlen;
      tag_next[EntryWidth'(fill_kept)] = ar_tag;
      fill_next = fill_kept + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_id <= '0;
      entry_beat <= '0;
      entry_left <= '0;
      entry_tag <= '0;
      fill <= '0;
    end else begin
      entry_valid <= valid_next;
      entry_id <= id_next;
      entry_beat <= beat_next;
      entry_left <= left_next;
      entry_tag <= tag_next;
      fill <= fill_next;
    end
  end

  // No burst of an earlier request may still be out on the ID of a new one
  always_comb begin
    ar_fresh = 1'b1;
    ar_beside_stale = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && entry_tag[entry] != ar_tag) begin
        if (entry_id[entry] == arid) begin
          ar_fresh = 1'b0;
        end
        if (entry_id[entry][ClientWidth:1] == ar_client) begin
          ar_beside_stale = 1'b1;
        end
      end
    end
  end

  // Tags go round 1 to 7 past those in use, and a tag is taken again only once nothing holds it
  always_comb begin
    tag_free = 1'b1;
    for (int client = 0; client < NumRdClients; client++) begin
      if (tag[client] == next_tag) begin
        tag_free = 1'b0;
      end
    end
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && entry_tag[entry] == next_tag) begin
        tag_free = 1'b0;
      end
    end
    if (arvalid && ar_tag == next_tag) begin
      tag_free = 1'b0;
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
  assign dat_fire = dat_valid & dat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      tag <= '0;
      base <= '0;
      length <= '0;
      position <= '0;
      errored <= '0;
      crossed <= '0;
    end else begin
      for (int client = 0; client < NumRdClients; client++) begin
        if (accept[client]) begin
          live[client] <= 1'b1;
          tag[client] <= next_tag;
          base[client] <= req_addr[client];
          length[client] <= req_len[client];
          position[client] <= '0;
          errored[client] <= 1'b0;
          crossed[client] <= 1'b0;
        end else begin
          if (abort[client] || (dat_fire[client] && dat_last[client])) begin
            live[client] <= 1'b0;
          end
          if (dat_fire[client] && !dat_error[client]) begin
            position[client] <= position[client] + XferLenWidth'(dat_count[client]);
          end
          if (r_fire && !r_stale && r_error && int'(r_client) == client) begin
            errored[client] <= 1'b1;
          end
          if (ar_new && int'(ar_client) == client && ar_tag == tag[client]
              && araddr[AddrWidth-1:BlockWidth] != base[client][AddrWidth-1:BlockWidth]) begin
            crossed[client] <= 1'b1;
          end
        end
      end
    end
  end

  // Each delivered beat against the bytes expected next
  always_comb begin
    for (int client = 0; client < NumRdClients; client++) begin
      logic [  XferLenWidth-1:0] left;
      logic [BeatCountWidth-1:0] count;
      left = length[client] - position[client];
      count = (left < XferLenWidth'(BeatBytes)) ? BeatCountWidth'(left)
          : BeatCountWidth'(BeatBytes);
      dat_in_request[client] = live[client];
      dat_count_ok[client] = (dat_count[client] == count) && (dat_last[client]
          == (left <= XferLenWidth'(BeatBytes)));
      dat_error_ok[client] = errored[client] && dat_last[client];
      dat_bytes_ok[client] = 1'b1;
      for (int lane = 0; lane < BeatBytes; lane++) begin
        if (lane < int'(dat_count[client])) begin
          if (dat_data[client][8*lane+:8] != tagged_byte(
                  tag[client], base[client] + AddrWidth'(position[client]) + AddrWidth'(lane)
              )) begin
            dat_bytes_ok[client] = 1'b0;
          end
        end
      end
      two_burst_done[client] = dat_fire[client] && dat_last[client] && !dat_error[client]
          && crossed[client];
    end
  end
endmodule

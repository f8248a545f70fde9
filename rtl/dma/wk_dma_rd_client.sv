// One read client of the DMA. A request is cut into bursts that stay inside one
// 128-byte block, and a burst is offered to the AR arbiter only when the return
// FIFO has room for all of its beats. Returned beats are realigned into the
// client's byte stream. An error beat or an abort flushes the FIFO and retires
// the AXI ID in use, so late beats of the old request are dropped on arrival.
module wk_dma_rd_client
  import wk_pkg::*;
#(
    parameter  int FifoDepth      = 32,
    parameter  int IdBursts       = 12,
    localparam int LaneWidth      = $clog2(BeatBytes),
    localparam int BeatAddrWidth  = AddrWidth - LaneWidth,
    localparam int BurstLenWidth  = $clog2(MaxBurstBeats),
    localparam int NumSlots       = 2,
    localparam int SlotCountWidth = $clog2(MaxReadsOutstanding + 1)
) (
    input logic clk,
    input logic rst_n,

    wk_dma_rd_if.dma client,

    // Burst offer to the AR arbiter
    output logic                     burst_valid,
    output logic [BeatAddrWidth-1:0] burst_beat_addr,
    output logic [BurstLenWidth-1:0] burst_len,
    output logic                     burst_slot,
    input  logic                     burst_grant,

    // Returned beats of this client
    input logic                    beat_valid,
    input logic                    beat_slot,
    input logic                    beat_last,
    input logic                    beat_error,
    input logic [AxiDataWidth-1:0] beat_data
);
  localparam int BlockWidth = $clog2(BurstBytes);
  localparam int BeatTotalWidth = XferLenWidth - LaneWidth + 1;
  localparam logic [SlotCountWidth-1:0] IdLimit = SlotCountWidth'(unsigned'(IdBursts));
  localparam int CreditWidth = $clog2(FifoDepth + 1);
  localparam int EntryWidth = AxiDataWidth + 1;
  localparam logic [BlockWidth:0] BlockBytes = (BlockWidth + 1)'(unsigned'(BurstBytes));

  logic up;
  logic active;
  logic slot_cur;
  logic accept;
  logic abort_kill;
  logic error_kill;
  logic kill;

  logic [AddrWidth-1:0] next_addr;
  logic [XferLenWidth-1:0] remaining;
  logic [CreditWidth-1:0] credit;
  logic [BlockWidth:0] block_room;
  logic [BlockWidth:0] take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BlockWidth-1:0] end_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CreditWidth-1:0] burst_beats;

  logic [LaneWidth-1:0] shift;
  logic [BeatTotalWidth-1:0] in_left;
  logic [BeatTotalWidth-1:0] out_left;
  logic [BeatCountWidth-1:0] last_count;
  logic have_prev;
  logic [AxiDataWidth-1:0] prev;
  logic [AxiDataWidth-1:0] aligned;
  logic out_free;
  logic out_last;
  logic emit;
  logic flush_beat;

  logic fifo_push;
  logic fifo_pop;
  logic fifo_pop_valid;
  logic [EntryWidth-1:0] fifo_pop_data;
  logic fifo_error;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [XferLenWidth:0] span_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumSlots-1:0][SlotCountWidth-1:0] slot_count;
  logic [NumSlots-1:0][SlotCountWidth-1:0] slot_count_next;
  logic [NumSlots-1:0] slot_retired;

  // Request
  assign client.req_ready = up && !active && !(&slot_retired);
  assign accept = client.req_valid && client.req_ready;
  assign client.busy = active;
  assign span_end = {1'b0, client.req_len} - 1'b1
      + (XferLenWidth + 1)'(client.req_addr[LaneWidth-1:0]);

  // Kill on abort or on an error beat at the FIFO head
  assign abort_kill = client.abort && active;
  assign error_kill = fifo_pop && fifo_error && !client.abort;
  assign kill = abort_kill || error_kill;

  // Next burst, cut at the 128-byte block
  assign block_room = BlockBytes - {1'b0, next_addr[BlockWidth-1:0]};
  assign take = (remaining < XferLenWidth'(block_room)) ? remaining[BlockWidth:0] : block_room;
  assign end_offset = next_addr[BlockWidth-1:0] + BlockWidth'(take - 1'b1);
  assign burst_len = end_offset[BlockWidth-1:LaneWidth] - next_addr[BlockWidth-1:LaneWidth];
  assign burst_beats = CreditWidth'(burst_len) + 1'b1;
  assign burst_beat_addr = next_addr[AddrWidth-1:LaneWidth];
  assign burst_slot = slot_cur;
  assign burst_valid = active && (remaining != '0) && (credit >= burst_beats)
      && (slot_count[slot_cur] < IdLimit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up <= 1'b0;
      active <= 1'b0;
      slot_cur <= 1'b0;
      remaining <= '0;
      next_addr <= '0;
    end else begin
      up <= 1'b1;
      if (accept) begin
        active <= 1'b1;
        slot_cur <= slot_retired[0];
        next_addr <= client.req_addr;
        remaining <= client.req_len;
      end else begin
        if (abort_kill || (client.dat_valid && client.dat_ready && client.dat_last)) begin
          active <= 1'b0;
        end
        if (kill) begin
          remaining <= '0;
        end else if (burst_grant) begin
          next_addr <= {next_addr[AddrWidth-1:BlockWidth] + 1'b1, BlockWidth'(0)};
          remaining <= remaining - XferLenWidth'(take);
        end
      end
    end
  end

  // FIFO room not yet promised to a burst
  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      credit <= CreditWidth'(FifoDepth);
    end else begin
      credit <= credit - (burst_grant ? burst_beats : '0) + CreditWidth'(fifo_pop);
    end
  end

  // Outstanding bursts per ID, a retired ID drains without a reader
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_count_next[slot] = slot_count[slot]
          + SlotCountWidth'(burst_grant && (int'(slot_cur) == slot))
          - SlotCountWidth'(beat_valid && beat_last && (int'(beat_slot) == slot));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_count   <= '0;
      slot_retired <= '0;
    end else begin
      slot_count <= slot_count_next;
      for (int slot = 0; slot < NumSlots; slot++) begin
        slot_retired[slot] <= (slot_retired[slot] || (kill && (int'(slot_cur) == slot)))
            && (slot_count_next[slot] != '0);
      end
    end
  end

  assign client.axi_pending = active && !slot_retired[slot_cur] && (slot_count[slot_cur] != '0);
  assign client.axi_beat = active && beat_valid && (beat_slot == slot_cur)
      && !slot_retired[slot_cur];

  // Return FIFO
  assign fifo_push = beat_valid && active && (beat_slot == slot_cur) && !slot_retired[slot_cur];

  wk_dma_rd_fifo #(
      .Width(EntryWidth),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (kill),
      .push     (fifo_push),
      .push_data({beat_error, beat_data}),
      .pop_valid(fifo_pop_valid),
      .pop      (fifo_pop),
      .pop_data (fifo_pop_data)
  );

  assign fifo_error = fifo_pop_data[AxiDataWidth];

  // Realign, one beat out per beat in after the first
  assign out_free = !client.dat_valid || client.dat_ready;
  assign fifo_pop = fifo_pop_valid && out_free && active && !client.abort;
  assign flush_beat = active && (in_left == '0) && (out_left != '0) && out_free && !client.abort;
  assign emit = (fifo_pop && !fifo_error && have_prev) || flush_beat;
  assign out_last = (out_left == BeatTotalWidth'(1'b1));
  assign aligned = (prev >> (8 * shift))
      | (fifo_pop_data[AxiDataWidth-1:0] << (8 * (BeatBytes - int'(shift))));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_left <= '0;
      out_left <= '0;
      have_prev <= 1'b0;
      shift <= '0;
      last_count <= '0;
    end else if (accept) begin
      in_left <= BeatTotalWidth'(span_end[XferLenWidth:LaneWidth]) + 1'b1;
      out_left <= BeatTotalWidth'(client.req_len[XferLenWidth-1:LaneWidth])
          + BeatTotalWidth'(client.req_len[LaneWidth-1:0] != '0);
      have_prev <= 1'b0;
      shift <= client.req_addr[LaneWidth-1:0];
      last_count <= (client.req_len[LaneWidth-1:0] == '0) ?
          BeatCountWidth'(BeatBytes) : BeatCountWidth'(client.req_len[LaneWidth-1:0]);
    end else if (kill) begin
      in_left  <= '0;
      out_left <= '0;
    end else begin
      if (fifo_pop) begin
        in_left   <= in_left - 1'b1;
        have_prev <= 1'b1;
      end
      if (emit) begin
        out_left <= out_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      prev <= fifo_pop_data[AxiDataWidth-1:0];
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n || abort_kill) begin
      client.dat_valid <= 1'b0;
    end else if (error_kill || emit) begin
      client.dat_valid <= 1'b1;
    end else if (client.dat_ready) begin
      client.dat_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (error_kill) begin
      client.dat_count <= '0;
      client.dat_last  <= 1'b1;
      client.dat_error <= 1'b1;
    end else if (emit) begin
      client.dat_data  <= aligned;
      client.dat_count <= out_last ? last_count : BeatCountWidth'(BeatBytes);
      client.dat_last  <= out_last;
      client.dat_error <= 1'b0;
    end
  end
endmodule

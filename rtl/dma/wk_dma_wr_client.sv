// One write client of the DMA. The client's byte stream is shifted onto bus
// lanes with strobes and buffered, and a burst is offered to the AW arbiter
// once all of its beats are in the buffer. The first error response of the
// request, a stop or an abort turns the bursts still waiting for their
// address into drops, which the W engine pops from the buffer without driving
// the bus. After an error or a stop the request ends once the bursts already
// issued have their responses and the user has stopped or handed over its last
// beat, and after an abort at once.
module wk_dma_wr_client
  import wk_pkg::*;
#(
    parameter  int FifoDepth      = 8,
    parameter  int IdBursts       = 6,
    localparam int LaneWidth      = $clog2(BeatBytes),
    localparam int BeatAddrWidth  = AddrWidth - LaneWidth,
    localparam int BurstLenWidth  = $clog2(MaxBurstBeats),
    localparam int NumSlots       = 2,
    localparam int SlotCountWidth = $clog2(MaxWritesOutstanding + 1)
) (
    input logic clk,
    input logic rst_n,

    wk_dma_wr_if.dma client,

    // Burst offer to the AW arbiter
    output logic                     burst_valid,
    output logic                     burst_drop,
    output logic [BeatAddrWidth-1:0] burst_beat_addr,
    output logic [BurstLenWidth-1:0] burst_len,
    output logic                     burst_slot,
    input  logic                     burst_grant,

    // Buffered beats to the W engine
    input  logic                    w_pop,
    output logic                    w_valid,
    output logic [AxiDataWidth-1:0] w_data,
    output logic [AxiStrbWidth-1:0] w_strb,

    // Responses of this client
    input logic resp_valid,
    input logic resp_slot,
    input logic resp_error,

    output logic [NumSlots-1:0][SlotCountWidth-1:0] slot_count,
    output logic [NumSlots-1:0] slot_retired
);
  localparam int BeatTotalWidth = XferLenWidth - LaneWidth + 1;
  localparam logic [SlotCountWidth-1:0] IdLimit = SlotCountWidth'(unsigned'(IdBursts));
  localparam int QueueCountWidth = $clog2(FifoDepth + 1);
  localparam int BurstEntryWidth = BeatAddrWidth + BurstLenWidth;

  logic up;
  logic active;
  logic errored;
  logic stopped;
  logic halted;
  logic slot_cur;
  logic accept;
  logic abort_kill;
  logic error_kill;
  logic stop_kill;
  logic kill;
  logic done_now;

  logic [LaneWidth-1:0] shift;
  logic [LaneWidth-1:0] end_lane;
  logic [BeatAddrWidth-1:0] beat_addr;
  logic [BeatTotalWidth-1:0] in_left;
  logic [BeatTotalWidth-1:0] bus_left;
  logic first;
  logic [AxiDataWidth-1:0] carry;
  logic [BurstLenWidth-1:0] part_beats;
  logic [BeatAddrWidth-1:0] part_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [XferLenWidth:0] span_end;
  /* verilator lint_on UNUSEDSIGNAL */

  logic room;
  logic take_beat;
  logic push_in;
  logic push_extra;
  logic push;
  logic burst_end;
  logic [AxiDataWidth-1:0] incoming;
  logic [AxiDataWidth-1:0] lanes;
  logic [AxiStrbWidth-1:0] first_mask;
  logic [AxiStrbWidth-1:0] last_mask;

  logic w_push_ready;
  logic queue_push;
  logic queue_push_ready;
  logic queue_valid;
  logic [BeatAddrWidth-1:0] queue_push_addr;
  logic [BurstLenWidth-1:0] queue_push_len;
  logic [QueueCountWidth-1:0] queue_count;
  logic [QueueCountWidth-1:0] queue_count_next;
  logic [QueueCountWidth-1:0] drop_count;
  logic [NumSlots-1:0][SlotCountWidth-1:0] slot_count_next;

  // Request
  assign client.req_ready = up && !active && !(&slot_retired);
  assign accept = client.req_valid && client.req_ready;
  assign client.busy = active;
  assign span_end = {1'b0, client.req_len} - 1'b1
      + (XferLenWidth + 1)'(client.req_addr[LaneWidth-1:0]);

  // Kill on abort, on the first error response of the request or on a stop
  assign abort_kill = client.abort && active;
  assign error_kill = resp_valid && resp_error && (resp_slot == slot_cur) && !slot_retired[slot_cur]
      && active && !errored && !client.abort;
  assign stop_kill = client.stop && active && !halted && !client.abort;
  assign kill = abort_kill || error_kill || stop_kill;
  assign halted = errored || stopped;
  assign client.error = errored && (active || client.done);

  // Pack the stream onto bus lanes
  assign room = w_push_ready && queue_push_ready;
  assign client.dat_ready = active && (in_left != '0) && (halted || room);
  assign take_beat = client.dat_valid && client.dat_ready;
  assign push_in = take_beat && !halted && !kill;
  assign push_extra = active && !halted && (in_left == '0) && (bus_left != '0) && room && !kill;
  assign push = push_in || push_extra;
  assign burst_end = (beat_addr[BurstLenWidth-1:0] == '1) || (bus_left == BeatTotalWidth'(1'b1));

  assign incoming = push_in ? client.dat_data : '0;
  assign lanes = (incoming << (8 * shift)) | (carry >> (8 * (BeatBytes - int'(shift))));
  assign first_mask = first ? ({AxiStrbWidth{1'b1}} << shift) : '1;
  assign last_mask = (bus_left == BeatTotalWidth'(1'b1)) ?
      ({AxiStrbWidth{1'b1}} >> (AxiStrbWidth - 1 - int'(end_lane))) : '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up <= 1'b0;
      active <= 1'b0;
      errored <= 1'b0;
      stopped <= 1'b0;
      slot_cur <= 1'b0;
      in_left <= '0;
      bus_left <= '0;
      part_beats <= '0;
      first <= 1'b0;
      shift <= '0;
      end_lane <= '0;
      beat_addr <= '0;
      part_addr <= '0;
    end else begin
      up <= 1'b1;
      if (accept) begin
        active <= 1'b1;
        errored <= 1'b0;
        stopped <= 1'b0;
        slot_cur <= slot_retired[0];
        shift <= client.req_addr[LaneWidth-1:0];
        end_lane <= span_end[LaneWidth-1:0];
        beat_addr <= client.req_addr[AddrWidth-1:LaneWidth];
        in_left <= BeatTotalWidth'(client.req_len[XferLenWidth-1:LaneWidth])
            + BeatTotalWidth'(client.req_len[LaneWidth-1:0] != '0);
        bus_left <= BeatTotalWidth'(span_end[XferLenWidth:LaneWidth]) + 1'b1;
        first <= 1'b1;
      end else if (abort_kill) begin
        active <= 1'b0;
        in_left <= '0;
        bus_left <= '0;
        part_beats <= '0;
      end else begin
        if (done_now) begin
          active <= 1'b0;
        end
        if (error_kill) begin
          errored <= 1'b1;
          bus_left <= '0;
          part_beats <= '0;
        end
        if (client.stop) begin
          stopped <= 1'b1;
        end
        if (stop_kill) begin
          bus_left   <= '0;
          part_beats <= '0;
        end
        if (take_beat) begin
          in_left <= in_left - 1'b1;
        end
        if (push) begin
          beat_addr <= beat_addr + 1'b1;
          bus_left <= bus_left - 1'b1;
          first <= 1'b0;
          part_beats <= burst_end ? '0 : part_beats + 1'b1;
          if (part_beats == '0) begin
            part_addr <= beat_addr;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_beat) begin
      carry <= client.dat_data;
    end
  end

  // Beat buffer
  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .Width(AxiDataWidth + AxiStrbWidth),
      .Depth(FifoDepth)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(push),
      .push_ready(w_push_ready),
      .push_data ({lanes, first_mask & last_mask}),
      .pop_valid (w_valid),
      .pop_ready (w_pop),
      .pop_data  ({w_data, w_strb}),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Complete bursts, and on a kill the partial one as a drop
  assign queue_push = (push && burst_end) || (kill && (part_beats != '0));
  assign queue_push_addr = (part_beats != '0) ? part_addr : beat_addr;
  assign queue_push_len = kill ? part_beats - 1'b1 : part_beats;

  wk_fifo #(
      .Width(BurstEntryWidth),
      .Depth(FifoDepth)
  ) u_bursts (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data ({queue_push_addr, queue_push_len}),
      .pop_valid (queue_valid),
      .pop_ready (burst_grant),
      .pop_data  ({burst_beat_addr, burst_len}),
      .count     (queue_count)
  );

  // A burst is held back in the cycle of its request's error response or stop, so nothing
  // reaches AW once the client has seen either
  assign burst_valid = queue_valid && (burst_drop
      || (!error_kill && !stop_kill && (slot_count[slot_cur] < IdLimit)));
  assign burst_drop = (drop_count != '0);
  assign burst_slot = slot_cur;
  assign queue_count_next = queue_count + QueueCountWidth'(queue_push)
      - QueueCountWidth'(burst_grant);

  // Every burst queued before a kill is dropped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count <= '0;
    end else if (kill) begin
      drop_count <= queue_count_next;
    end else if (burst_grant && burst_drop) begin
      drop_count <= drop_count - 1'b1;
    end
  end

  // Outstanding bursts per ID
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_count_next[slot] = slot_count[slot]
          + SlotCountWidth'(burst_grant && !burst_drop && (int'(slot_cur) == slot))
          - SlotCountWidth'(resp_valid && (int'(resp_slot) == slot));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_count   <= '0;
      slot_retired <= '0;
    end else begin
      slot_count <= slot_count_next;
      for (int slot = 0; slot < NumSlots; slot++) begin
        slot_retired[slot] <= (slot_retired[slot] || (abort_kill && (int'(slot_cur) == slot)))
            && (slot_count_next[slot] != '0);
      end
    end
  end

  // Done once the stream is in or stopped and every issued burst has its response
  assign done_now = active && !kill && (stopped || (in_left == '0)) && (halted || (bus_left == '0))
      && (part_beats == '0) && (queue_count == drop_count) && (slot_count[slot_cur] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      client.done <= 1'b0;
      client.done_error <= 1'b0;
    end else begin
      client.done <= done_now;
      client.done_error <= done_now && errored;
    end
  end

  assign client.axi_pending = active && (slot_count[slot_cur] != '0);
  assign client.abandoned = |slot_retired;
  assign client.axi_beat = active && resp_valid && (resp_slot == slot_cur)
      && !slot_retired[slot_cur];
endmodule

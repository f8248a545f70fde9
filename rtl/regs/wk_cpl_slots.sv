// In-order completion slots, four per queue. A fetch reserves the next slot of
// its queue with the descriptor's ring index, the scheduler fills slots by
// (queue, index) in any order, and the head slot of each queue is offered to
// the completion writer once it is full.
module wk_cpl_slots
  import wk_pkg::*;
#(
    parameter int SlotsPerQueue  = 4,
    parameter int SlotCountWidth = $clog2(SlotsPerQueue + 1)
) (
    input logic clk,
    input logic rst_n,

    // Reservation at the fetch transfer
    input logic                      reserve_valid,
    input logic [    QueueWidth-1:0] reserve_qid,
    input logic [RingIndexWidth-1:0] reserve_index,

    wk_cpl_if.regs cpl,

    input logic [NumQueues-1:0] retire,
    input logic [NumQueues-1:0] drop,

    output logic [NumQueues-1:0][SlotCountWidth-1:0] inflight,
    output logic [NumQueues-1:0]                     head_full,
    output cpl_t [NumQueues-1:0]                     head_record,
    output logic [NumQueues-1:0]                     arriving
);
  localparam int SlotWidth = $clog2(SlotsPerQueue);

  typedef struct packed {
    logic [7:0]  status;
    logic [7:0]  flags;
    logic [7:0]  detail;
    logic [7:0]  half_iters;
    logic [15:0] tag;
    logic [23:0] crc_rem;
  } result_t;

  // Slot state
  logic [NumQueues-1:0][SlotsPerQueue-1:0] reserved;
  logic [NumQueues-1:0][SlotsPerQueue-1:0] full;
  logic [NumQueues-1:0][SlotsPerQueue-1:0][RingIndexWidth-1:0] slot_index;
  result_t [NumQueues-1:0][SlotsPerQueue-1:0] slot_result;
  logic [NumQueues-1:0][SlotWidth-1:0] alloc_ptr;
  logic [NumQueues-1:0][SlotWidth-1:0] retire_ptr;

  // Arrival stage
  logic in_valid;
  logic [QueueWidth-1:0] in_qid;
  logic [RingIndexWidth-1:0] in_index;
  result_t in_result;
  logic [SlotsPerQueue-1:0] hit;
  logic store;
  logic [SlotWidth-1:0] store_slot;

  // Reserved words are written as zero, and the slot keeps the ring index
  logic unused_record;
  assign unused_record = ^{
    cpl.record.reserved, cpl.record.w2_rsvd, cpl.record.w1_rsvd, cpl.record.index
  };

  // Take every record at once and match it to its slot in the next cycle
  assign cpl.ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= cpl.valid && cpl.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl.valid && cpl.ready) begin
      in_qid <= cpl.qid;
      in_index <= cpl.index;
      in_result.status <= cpl.record.status;
      in_result.flags <= cpl.record.flags;
      in_result.detail <= cpl.record.detail;
      in_result.half_iters <= cpl.record.half_iters;
      in_result.tag <= cpl.record.tag;
      in_result.crc_rem <= cpl.record.crc_rem;
    end
  end

  always_comb begin
    for (int slot = 0; slot < SlotsPerQueue; slot++) begin
      hit[slot] = reserved[in_qid][slot] && !full[in_qid][slot]
          && (slot_index[in_qid][slot] == in_index);
    end
    store_slot = '0;
    for (int slot = SlotsPerQueue - 1; slot >= 0; slot--) begin
      if (hit[slot]) begin
        store_slot = SlotWidth'(unsigned'(slot));
      end
    end
  end

  assign store = in_valid && (hit != '0);

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      arriving[q] = in_valid && (in_qid == QueueWidth'(unsigned'(q)));
    end
  end

  // Slot bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
      full <= '0;
      alloc_ptr <= '0;
      retire_ptr <= '0;
      inflight <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (drop[q]) begin
          reserved[q] <= '0;
          full[q] <= '0;
          alloc_ptr[q] <= '0;
          retire_ptr[q] <= '0;
          inflight[q] <= '0;
        end else begin
          if (reserve_valid && (reserve_qid == QueueWidth'(unsigned'(q)))) begin
            reserved[q][alloc_ptr[q]] <= 1'b1;
            alloc_ptr[q] <= alloc_ptr[q] + 1'b1;
          end
          if (store && (in_qid == QueueWidth'(unsigned'(q)))) begin
            full[q][store_slot] <= 1'b1;
          end
          if (retire[q]) begin
            reserved[q][retire_ptr[q]] <= 1'b0;
            full[q][retire_ptr[q]] <= 1'b0;
            retire_ptr[q] <= retire_ptr[q] + 1'b1;
          end
          inflight[q] <= inflight[q]
              + SlotCountWidth'(reserve_valid && (reserve_qid == QueueWidth'(unsigned'(q))))
              - SlotCountWidth'(retire[q]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reserve_valid) begin
      slot_index[reserve_qid][alloc_ptr[reserve_qid]] <= reserve_index;
    end
    if (store) begin
      slot_result[in_qid][store_slot] <= in_result;
    end
  end

  // Head record of every queue, reserved words zero
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      result_t head;
      head = slot_result[q][retire_ptr[q]];
      head_full[q] = full[q][retire_ptr[q]];
      head_record[q] = '0;
      head_record[q].status = head.status;
      head_record[q].flags = head.flags;
      head_record[q].detail = head.detail;
      head_record[q].half_iters = head.half_iters;
      head_record[q].tag = head.tag;
      head_record[q].index = slot_index[q][retire_ptr[q]];
      head_record[q].crc_rem = head.crc_rem;
    end
  end
endmodule

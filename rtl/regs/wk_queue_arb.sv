// Fetch arbiter. Strict queues win in index order, and the other queues share
// by weighted round robin: the queue holding the turn keeps it for up to
// WEIGHT fetches, then the turn passes to the next eligible queue. The winner
// is registered as the offer, which is held until the scheduler takes it.
module wk_queue_arb
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NumQueues-1:0]                     eligible,
    input logic [NumQueues-1:0]                     strict,
    input logic [NumQueues-1:0][               7:0] weight,
    input logic [NumQueues-1:0][     AddrWidth-1:0] desc_addr,
    input logic [NumQueues-1:0][RingIndexWidth-1:0] dq_head,

    wk_fetch_if.regs fetch,

    output logic [NumQueues-1:0] pop,
    output logic [NumQueues-1:0] offer_pending
);
  logic offer_valid;
  logic [QueueWidth-1:0] offer_qid;
  logic [AddrWidth-1:0] offer_addr;
  logic [RingIndexWidth-1:0] offer_index;

  logic [QueueWidth-1:0] turn_owner;
  logic [7:0] turn_used;

  logic [NumQueues-1:0] strict_ready;
  logic [NumQueues-1:0] shared_ready;
  logic strict_hit;
  logic [QueueWidth-1:0] strict_pick;
  logic shared_hit;
  logic [QueueWidth-1:0] shared_pick;
  logic [7:0] owner_weight;
  logic owner_keeps;
  logic pick_valid;
  logic [QueueWidth-1:0] pick;
  logic take;

  assign strict_ready = eligible & strict;
  assign shared_ready = eligible & ~strict;

  // Lowest strict queue
  always_comb begin
    strict_hit  = 1'b0;
    strict_pick = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (strict_ready[q]) begin
        strict_hit  = 1'b1;
        strict_pick = QueueWidth'(unsigned'(q));
      end
    end
  end

  // Next shared queue after the owner, the owner itself last
  assign owner_weight = (weight[turn_owner] == '0) ? 8'd1 : weight[turn_owner];
  assign owner_keeps  = shared_ready[turn_owner] && (turn_used < owner_weight);

  always_comb begin
    logic [QueueWidth-1:0] candidate;
    shared_hit  = 1'b0;
    shared_pick = turn_owner;
    for (int step = NumQueues; step >= 1; step--) begin
      candidate = turn_owner + QueueWidth'(unsigned'(step));
      if (shared_ready[candidate]) begin
        shared_hit  = 1'b1;
        shared_pick = candidate;
      end
    end
  end

  // An offer is made only while the scheduler can take it, so it never waits in the
  // register. A queue disabled in the cycle it is picked still gets that one fetch.
  assign pick_valid = !offer_valid && fetch.ready && (strict_hit || shared_hit);
  assign pick = strict_hit ? strict_pick : (owner_keeps ? turn_owner : shared_pick);
  assign take = fetch.valid && fetch.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
      offer_qid   <= '0;
      turn_owner  <= '0;
      turn_used   <= '0;
    end else begin
      if (take) begin
        offer_valid <= 1'b0;
      end else if (pick_valid) begin
        offer_valid <= 1'b1;
        offer_qid   <= pick;
        if (!strict_hit) begin
          if (owner_keeps) begin
            turn_used <= turn_used + 1'b1;
          end else begin
            turn_owner <= shared_pick;
            turn_used  <= 8'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      offer_addr  <= desc_addr[pick];
      offer_index <= dq_head[pick];
    end
  end

  assign fetch.valid = rst_n && offer_valid;
  assign fetch.qid   = offer_qid;
  assign fetch.addr  = offer_addr;
  assign fetch.index = offer_index;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      pop[q] = take && (offer_qid == QueueWidth'(unsigned'(q)));
      offer_pending[q] = offer_valid && (offer_qid == QueueWidth'(unsigned'(q)));
    end
  end
endmodule

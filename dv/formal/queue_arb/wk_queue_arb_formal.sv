// Proof wrapper of wk_queue_arb: eligibility, strict order, held offers and
// the round-robin wait of a shared queue, with weights up to MaxWeight
module wk_queue_arb_formal
  import wk_pkg::*;
#(
    parameter  int MaxWeight = 3,
    localparam int PassWidth = 10,
    localparam int TagWidth  = 3
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [NumQueues-1:0]               eligible,
    input logic [NumQueues-1:0]               strict,
    input logic [NumQueues-1:0][         7:0] weight,
    input logic [NumQueues-1:0][TagWidth-1:0] addr_tag,
    input logic [NumQueues-1:0][TagWidth-1:0] head_tag,
    input logic                               fetch_ready
);
  localparam logic [PassWidth-1:0] PassBound = PassWidth'((NumQueues - 1) * MaxWeight);

  wk_fetch_if fetch ();

  logic [NumQueues-1:0][AddrWidth-1:0] desc_addr;
  logic [NumQueues-1:0][RingIndexWidth-1:0] dq_head;
  logic [NumQueues-1:0] pop;
  logic [NumQueues-1:0] offer_pending;

  logic new_offer;
  logic held_offer;
  logic [NumQueues-1:0] last_eligible;
  logic [NumQueues-1:0] last_strict;
  logic [NumQueues-1:0][AddrWidth-1:0] last_desc_addr;
  logic [NumQueues-1:0][RingIndexWidth-1:0] last_dq_head;
  logic [QueueWidth-1:0] last_qid;
  logic [RingIndexWidth-1:0] last_index;
  logic strict_waiting;
  logic [QueueWidth-1:0] lowest_strict;
  logic [NumQueues-1:0][PassWidth-1:0] passed;
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  // Narrow payloads keep the state small; the arbiter only moves them
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      desc_addr[q] = AddrWidth'(addr_tag[q]);
      dq_head[q]   = RingIndexWidth'(head_tag[q]);
    end
  end

  assign fetch.ready = fetch_ready;

  wk_queue_arb u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .eligible     (eligible),
      .strict       (strict),
      .weight       (weight),
      .desc_addr    (desc_addr),
      .dq_head      (dq_head),
      .fetch        (fetch),
      .pop          (pop),
      .offer_pending(offer_pending)
  );

  wk_queue_arb_track #(
      .PassWidth(PassWidth)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .eligible      (eligible),
      .strict        (strict),
      .desc_addr     (desc_addr),
      .dq_head       (dq_head),
      .fetch_valid   (fetch.valid),
      .fetch_ready   (fetch.ready),
      .fetch_qid     (fetch.qid),
      .fetch_index   (fetch.index),
      .new_offer     (new_offer),
      .held_offer    (held_offer),
      .last_eligible (last_eligible),
      .last_strict   (last_strict),
      .last_desc_addr(last_desc_addr),
      .last_dq_head  (last_dq_head),
      .last_qid      (last_qid),
      .last_index    (last_index),
      .strict_waiting(strict_waiting),
      .lowest_strict (lowest_strict),
      .passed        (passed)
  );

  // Environment: weights within the size of this proof
  always_comb begin
    if (init) begin
      assume (!rst_n);
    end
    for (int q = 0; q < NumQueues; q++) begin
      assume (weight[q] <= 8'(MaxWeight));
    end
  end

  // Properties
  always_comb begin
    if (!rst_n) begin
      assert (!fetch.valid);
    end
    if (!init && rst_n) begin
      if (new_offer) begin
        assert (last_eligible[fetch.qid]);
        assert (fetch.addr == last_desc_addr[fetch.qid] && fetch.index == last_dq_head[fetch.qid]);
      end
      if (new_offer && strict_waiting) begin
        assert (fetch.qid == lowest_strict);
      end
      if (held_offer) begin
        assert (fetch.qid == last_qid && fetch.index == last_index);
      end
      for (int q = 0; q < NumQueues; q++) begin
        assert (passed[q] <= PassBound);
        assert (pop[q] == (fetch.valid && fetch.ready && fetch.qid == QueueWidth'(unsigned'(q))));
        assert (offer_pending[q] == (fetch.valid && fetch.qid == QueueWidth'(unsigned'(q))));
      end
    end
  end

  // An offer follows every idle cycle with an eligible queue and ready high
  logic last_idle_eligible;
  always_ff @(posedge clk) begin
    last_idle_eligible <= rst_n && !fetch.valid && fetch.ready && (eligible != '0);
  end

  always_comb begin
    if (!init && rst_n && last_idle_eligible) begin
      assert (fetch.valid);
    end
  end

  // Reachability
  always_comb begin
    if (!init && rst_n) begin
      cover (passed[2] == PassBound);
      cover (new_offer && strict_waiting && fetch.qid == 2'd3);
    end
  end
endmodule

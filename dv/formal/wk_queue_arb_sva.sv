// Eligibility, strict order, held offers and round-robin wait of
// wk_queue_arb, bound to it
module wk_queue_arb_sva
  import wk_pkg::*;
#(
    parameter int MaxWeight = 255,
    parameter int PassWidth = 10
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [     NumQueues-1:0]                     eligible,
    input logic [     NumQueues-1:0]                     strict,
    input logic [     NumQueues-1:0][               7:0] weight,
    input logic [     NumQueues-1:0][     AddrWidth-1:0] desc_addr,
    input logic [     NumQueues-1:0][RingIndexWidth-1:0] dq_head,
    input logic                                          fetch_valid,
    input logic                                          fetch_ready,
    input logic [    QueueWidth-1:0]                     fetch_qid,
    input logic [     AddrWidth-1:0]                     fetch_addr,
    input logic [RingIndexWidth-1:0]                     fetch_index,
    input logic [     NumQueues-1:0]                     pop,
    input logic [     NumQueues-1:0]                     offer_pending
);
  localparam logic [PassWidth-1:0] PassBound = PassWidth'((NumQueues - 1) * MaxWeight);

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

  wk_queue_arb_track #(
      .PassWidth(PassWidth)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .eligible      (eligible),
      .strict        (strict),
      .desc_addr     (desc_addr),
      .dq_head       (dq_head),
      .fetch_valid   (fetch_valid),
      .fetch_ready   (fetch_ready),
      .fetch_qid     (fetch_qid),
      .fetch_index   (fetch_index),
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

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !fetch_valid)
  else $error("offer in reset");

  a_offer_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) new_offer |-> last_eligible[fetch_qid])
  else $error("offer to ineligible queue %0d", fetch_qid);

  a_offer_payload :
  assert property (@(posedge clk) disable iff (!rst_n) new_offer |->
      fetch_addr == last_desc_addr[fetch_qid] && fetch_index == last_dq_head[fetch_qid])
  else $error("offer payload not from queue %0d", fetch_qid);

  a_strict_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_offer && strict_waiting |-> fetch_qid == lowest_strict)
  else $error("offer to queue %0d, strict queue %0d waits", fetch_qid, lowest_strict);

  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_offer |-> fetch_qid == last_qid && fetch_index == last_index)
  else $error("offer changed before it was taken");

  a_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fetch_valid && fetch_ready && eligible != '0 |=> fetch_valid)
  else $error("no offer after an idle, ready cycle with an eligible queue");

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed[q] <= PassBound)
    else $error("queue %0d passed over %0d times", q, passed[q]);

    a_pop :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop[q] == (fetch_valid && fetch_ready && fetch_qid == QueueWidth'(unsigned'(q))))
    else $error("pop of queue %0d without its transfer", q);

    a_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        offer_pending[q] == (fetch_valid && fetch_qid == QueueWidth'(unsigned'(q))))
    else $error("offer_pending of queue %0d wrong", q);
  end
endmodule

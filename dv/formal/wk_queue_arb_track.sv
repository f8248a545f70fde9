// Previous-cycle view and starvation counters beside a wk_queue_arb
module wk_queue_arb_track
  import wk_pkg::*;
#(
    parameter int PassWidth = 10
) (
    input logic clk,
    input logic rst_n,

    input logic [     NumQueues-1:0]                     eligible,
    input logic [     NumQueues-1:0]                     strict,
    input logic [     NumQueues-1:0][     AddrWidth-1:0] desc_addr,
    input logic [     NumQueues-1:0][RingIndexWidth-1:0] dq_head,
    input logic                                          fetch_valid,
    input logic                                          fetch_ready,
    input logic [    QueueWidth-1:0]                     fetch_qid,
    input logic [RingIndexWidth-1:0]                     fetch_index,

    output logic                                          new_offer,
    output logic                                          held_offer,
    output logic [     NumQueues-1:0]                     last_eligible,
    output logic [     NumQueues-1:0]                     last_strict,
    output logic [     NumQueues-1:0][     AddrWidth-1:0] last_desc_addr,
    output logic [     NumQueues-1:0][RingIndexWidth-1:0] last_dq_head,
    output logic [    QueueWidth-1:0]                     last_qid,
    output logic [RingIndexWidth-1:0]                     last_index,
    output logic                                          strict_waiting,
    output logic [    QueueWidth-1:0]                     lowest_strict,
    output logic [     NumQueues-1:0][     PassWidth-1:0] passed
);
  logic last_valid;
  logic last_take;
  logic [NumQueues-1:0] last_strict_ready;

  // Registered view of the previous cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_take  <= 1'b0;
    end else begin
      last_valid <= fetch_valid;
      last_take  <= fetch_valid && fetch_ready;
    end
  end

  always_ff @(posedge clk) begin
    last_eligible  <= eligible;
    last_strict    <= strict;
    last_desc_addr <= desc_addr;
    last_dq_head   <= dq_head;
    last_qid       <= fetch_qid;
    last_index     <= fetch_index;
  end

  assign new_offer = fetch_valid && !last_valid;
  assign held_offer = fetch_valid && last_valid && !last_take;

  // Lowest strict queue that was eligible in the previous cycle
  assign last_strict_ready = last_eligible & last_strict;
  assign strict_waiting = (last_strict_ready != '0);
  always_comb begin
    lowest_strict = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (last_strict_ready[q]) begin
        lowest_strict = QueueWidth'(unsigned'(q));
      end
    end
  end

  // Offers to other shared queues while queue q waits its turn: q was
  // eligible and shared, and no strict queue was eligible, at every pick
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (!eligible[q] || strict[q]) begin
          passed[q] <= '0;
        end else if (new_offer && fetch_qid == QueueWidth'(unsigned'(q))) begin
          passed[q] <= '0;
        end else if (new_offer && !strict_waiting && last_eligible[q] && !last_strict[q]
                     && !last_strict[fetch_qid] && passed[q] != '1) begin
          passed[q] <= passed[q] + 1'b1;
        end
      end
    end
  end
endmodule

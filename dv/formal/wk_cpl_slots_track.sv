// Reference of the completion slots: jobs numbered per queue in fetch order
module wk_cpl_slots_track
  import wk_pkg::*;
#(
    parameter  int SlotsPerQueue  = 4,
    parameter  int JobWidth       = 4,
    localparam int SlotCountWidth = $clog2(SlotsPerQueue + 1),
    localparam int PosWidth       = (SlotsPerQueue > 1) ? $clog2(SlotsPerQueue) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                      reserve_valid,
    input logic [    QueueWidth-1:0] reserve_qid,
    input logic [RingIndexWidth-1:0] reserve_index,
    input logic                      cpl_fire,
    input logic [    QueueWidth-1:0] cpl_qid,
    input logic [      JobWidth-1:0] cpl_job,
    input logic [     NumQueues-1:0] retire,
    input logic [     NumQueues-1:0] drop,

    // Per queue: next job to reserve, oldest job, jobs in flight
    output logic [NumQueues-1:0][      JobWidth-1:0] next_job,
    output logic [NumQueues-1:0][      JobWidth-1:0] oldest_job,
    output logic [NumQueues-1:0][SlotCountWidth-1:0] model_inflight,

    // Per queue and job position (job number modulo SlotsPerQueue)
    output logic [NumQueues-1:0][SlotsPerQueue-1:0]                     sent,
    output logic [NumQueues-1:0][SlotsPerQueue-1:0]                     landed,
    output logic [NumQueues-1:0][SlotsPerQueue-1:0][RingIndexWidth-1:0] job_index,

    // Oldest job of each queue
    output logic [NumQueues-1:0]                     oldest_landed,
    output logic [NumQueues-1:0][RingIndexWidth-1:0] oldest_index,

    // Offset of the record's job behind the oldest job of its queue
    output logic [JobWidth-1:0] cpl_offset
);
  logic [NumQueues-1:0][JobWidth-1:0] distance;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      distance[q] = next_job[q] - oldest_job[q];
      model_inflight[q] = SlotCountWidth'(distance[q]);
      oldest_landed[q] = landed[q][PosWidth'(oldest_job[q])];
      oldest_index[q] = job_index[q][PosWidth'(oldest_job[q])];
    end
    cpl_offset = cpl_job - oldest_job[cpl_qid];
  end

  // A record is stored one cycle after its transfer and seen at the head one
  // cycle later, so landed follows sent by a cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_job   <= '0;
      oldest_job <= '0;
      sent       <= '0;
      landed     <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (drop[q]) begin
          next_job[q]   <= '0;
          oldest_job[q] <= '0;
          sent[q]       <= '0;
          landed[q]     <= '0;
        end else begin
          landed[q] <= sent[q];
          if (reserve_valid && reserve_qid == QueueWidth'(unsigned'(q))) begin
            next_job[q] <= next_job[q] + 1'b1;
          end
          if (cpl_fire && cpl_qid == QueueWidth'(unsigned'(q))) begin
            sent[q][PosWidth'(cpl_job)] <= 1'b1;
          end
          if (retire[q]) begin
            oldest_job[q] <= oldest_job[q] + 1'b1;
            sent[q][PosWidth'(oldest_job[q])] <= 1'b0;
            landed[q][PosWidth'(oldest_job[q])] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reserve_valid) begin
      job_index[reserve_qid][PosWidth'(next_job[reserve_qid])] <= reserve_index;
    end
  end
endmodule

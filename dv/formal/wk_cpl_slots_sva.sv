// Ring order and one record per reserved slot of wk_cpl_slots, bound to it.
// Jobs are numbered per queue in fetch order and carry their number as tag.
module wk_cpl_slots_sva
  import wk_pkg::*;
#(
    parameter  int SlotsPerQueue  = 4,
    parameter  int JobWidth       = 16,
    localparam int SlotCountWidth = $clog2(SlotsPerQueue + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      reserve_valid,
    input logic [    QueueWidth-1:0] reserve_qid,
    input logic [RingIndexWidth-1:0] reserve_index,
    input logic                      cpl_valid,
    input logic                      cpl_ready,
    input logic [    QueueWidth-1:0] cpl_qid,
    input cpl_t                      cpl_record,

    input logic [NumQueues-1:0]                     retire,
    input logic [NumQueues-1:0]                     drop,
    input logic [NumQueues-1:0][SlotCountWidth-1:0] inflight,
    input logic [NumQueues-1:0]                     head_full,
    input cpl_t [NumQueues-1:0]                     head_record
);

  logic [NumQueues-1:0][JobWidth-1:0] next_job;
  logic [NumQueues-1:0][JobWidth-1:0] oldest_job;
  logic [NumQueues-1:0][SlotCountWidth-1:0] model_inflight;
  logic [NumQueues-1:0][SlotsPerQueue-1:0] sent;
  logic [NumQueues-1:0][SlotsPerQueue-1:0] landed;
  logic [NumQueues-1:0][SlotsPerQueue-1:0][RingIndexWidth-1:0] job_index;
  logic [NumQueues-1:0] oldest_landed;
  logic [NumQueues-1:0][RingIndexWidth-1:0] oldest_index;
  logic [JobWidth-1:0] cpl_offset;

  wk_cpl_slots_track #(
      .SlotsPerQueue(SlotsPerQueue),
      .JobWidth     (JobWidth)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .reserve_valid (reserve_valid),
      .reserve_qid   (reserve_qid),
      .reserve_index (reserve_index),
      .cpl_fire      (cpl_valid && cpl_ready),
      .cpl_qid       (cpl_qid),
      .cpl_job       (JobWidth'(cpl_record.tag)),
      .retire        (retire),
      .drop          (drop),
      .next_job      (next_job),
      .oldest_job    (oldest_job),
      .model_inflight(model_inflight),
      .sent          (sent),
      .landed        (landed),
      .job_index     (job_index),
      .oldest_landed (oldest_landed),
      .oldest_index  (oldest_index),
      .cpl_offset    (cpl_offset)
  );

  a_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_ready)
  else $error("record refused");

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    a_inflight :
    assert property (@(posedge clk) disable iff (!rst_n) inflight[q] == model_inflight[q])
    else $error("queue %0d: %0d in flight, %0d reserved", q, inflight[q], model_inflight[q]);

    a_inflight_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        JobWidth'(next_job[q] - oldest_job[q]) <= JobWidth'(unsigned'(SlotsPerQueue)))
    else $error("queue %0d: more jobs than slots", q);

    a_head_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_full[q] == (model_inflight[q] != '0 && oldest_landed[q]))
    else $error("queue %0d: head full %0b for job %0d", q, head_full[q], oldest_job[q]);

    a_head_job :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_full[q] |-> head_record[q].tag == 16'(oldest_job[q]))
    else
      $error("queue %0d: head holds job %0d, oldest is %0d", q, head_record[q].tag, oldest_job[q]);

    a_head_index :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_full[q] |-> head_record[q].index == oldest_index[q])
    else
      $error("queue %0d: head index %0d, expected %0d", q, head_record[q].index, oldest_index[q]);

    a_head_reserved_zero :
    assert property (@(posedge clk) disable iff (!rst_n) head_full[q] |->
        head_record[q].reserved == '0 && head_record[q].w2_rsvd == '0
        && head_record[q].w1_rsvd == '0)
    else $error("queue %0d: reserved record bits set", q);
  end
endmodule

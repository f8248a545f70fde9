// Proof wrapper of wk_cpl_slots: fetch order against record order. Ring
// indices are either any values that differ from those of the queue's jobs in
// flight (FreeIndex) or come from descriptor rings of one symbolic size, where
// a queue fetches only while it has fewer jobs in flight than ring entries.
module wk_cpl_slots_formal
  import wk_pkg::*;
#(
    parameter  int SlotsPerQueue  = 4,
    parameter  bit FreeIndex      = 1'b1,
    localparam int JobWidth       = 4,
    localparam int SlotCountWidth = $clog2(SlotsPerQueue + 1),
    localparam int PosWidth       = (SlotsPerQueue > 1) ? $clog2(SlotsPerQueue) : 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      reserve_valid,
    input logic [    QueueWidth-1:0] reserve_qid,
    input logic [RingIndexWidth-1:0] free_index,
    input logic                      cpl_valid,
    input logic [    QueueWidth-1:0] cpl_qid,
    input logic [      JobWidth-1:0] cpl_job,
    input logic [     NumQueues-1:0] retire,
    input logic [     NumQueues-1:0] drop
);
  localparam int SizeWidth = RingIndexWidth + 1;
  localparam logic [SlotCountWidth-1:0] SlotLimit = SlotCountWidth'(SlotsPerQueue);

  wk_cpl_if cpl ();

  logic [RingIndexWidth-1:0] reserve_index;
  logic [NumQueues-1:0][SlotCountWidth-1:0] inflight;
  logic [NumQueues-1:0] head_full;
  cpl_t [NumQueues-1:0] head_record;
  logic [NumQueues-1:0] arriving;

  logic cpl_fire;
  logic [NumQueues-1:0][JobWidth-1:0] next_job;
  logic [NumQueues-1:0][JobWidth-1:0] oldest_job;
  logic [NumQueues-1:0][SlotCountWidth-1:0] model_inflight;
  logic [NumQueues-1:0][SlotsPerQueue-1:0] sent;
  logic [NumQueues-1:0][SlotsPerQueue-1:0] landed;
  logic [NumQueues-1:0][SlotsPerQueue-1:0][RingIndexWidth-1:0] job_index;
  logic [NumQueues-1:0] oldest_landed;
  logic [NumQueues-1:0][RingIndexWidth-1:0] oldest_index;
  logic [JobWidth-1:0] cpl_offset;
  logic [NumQueues-1:0][SlotsPerQueue-1:0][PosWidth-1:0] behind;
  logic [NumQueues-1:0][SlotsPerQueue-1:0] outstanding;
  logic [NumQueues-1:0][SlotsPerQueue-1:0][JobWidth-1:0] job_at;
  logic [JobWidth-1:0] in_job;
  logic [PosWidth-1:0] in_pos;

  // Descriptor rings of one symbolic size, cleared by the queue reset
  logic [SizeWidth-1:0] ring_size;
  logic [NumQueues-1:0][RingIndexWidth-1:0] ring_head;
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init      <= 1'b0;
    ring_size <= ring_size;
  end

  function automatic logic [RingIndexWidth-1:0] ring_next(input logic [RingIndexWidth-1:0] index,
                                                          input logic [SizeWidth-1:0] size);
    return (SizeWidth'(index) + 1'b1 >= size) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_head <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (drop[q]) begin
          ring_head[q] <= '0;
        end else if (reserve_valid && reserve_qid == QueueWidth'(unsigned'(q))) begin
          ring_head[q] <= ring_next(ring_head[q], ring_size);
        end
      end
    end
  end

  assign reserve_index = FreeIndex ? free_index : ring_head[reserve_qid];

  // Records carry the job number as tag and the ring index of that job
  assign cpl.valid = cpl_valid;
  assign cpl.qid = cpl_qid;
  assign cpl.index = job_index[cpl_qid][PosWidth'(cpl_job)];
  always_comb begin
    cpl.record = '0;
    cpl.record.tag = 16'(cpl_job);
    cpl.record.index = cpl.index;
  end
  assign cpl_fire = cpl.valid && cpl.ready;

  wk_cpl_slots #(
      .SlotsPerQueue (SlotsPerQueue),
      .SlotCountWidth(SlotCountWidth)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .reserve_valid(reserve_valid),
      .reserve_qid  (reserve_qid),
      .reserve_index(reserve_index),
      .cpl          (cpl),
      .retire       (retire),
      .drop         (drop),
      .inflight     (inflight),
      .head_full    (head_full),
      .head_record  (head_record),
      .arriving     (arriving)
  );

  wk_cpl_slots_track #(
      .SlotsPerQueue(SlotsPerQueue),
      .JobWidth     (JobWidth)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .reserve_valid (reserve_valid),
      .reserve_qid   (reserve_qid),
      .reserve_index (reserve_index),
      .cpl_fire      (cpl_fire),
      .cpl_qid       (cpl_qid),
      .cpl_job       (cpl_job),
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

  // Environment: the arbiter, the scheduler, the writer and the queue reset
  always_comb begin
    if (init) begin
      assume (!rst_n);
    end
    assume (ring_size >= SizeWidth'(2) && ring_size <= SizeWidth'(RingSizeMax));
    if (reserve_valid) begin
      assume (inflight[reserve_qid] < SlotLimit && !drop[reserve_qid]);
      if (!FreeIndex) begin
        assume (SizeWidth'(inflight[reserve_qid]) < ring_size);
      end
      for (int slot = 0; slot < SlotsPerQueue; slot++) begin
        if (FreeIndex && outstanding[reserve_qid][slot]) begin
          assume (job_index[reserve_qid][slot] != free_index);
        end
      end
    end
    if (cpl_fire) begin
      assume (SlotCountWidth'(cpl_offset) < model_inflight[cpl_qid]
              && cpl_offset < JobWidth'(SlotsPerQueue));
      assume (!sent[cpl_qid][PosWidth'(cpl_job)] && !drop[cpl_qid]);
    end
    for (int q = 0; q < NumQueues; q++) begin
      if (retire[q]) begin
        assume (head_full[q] && !drop[q]);
      end
      if (drop[q]) begin
        assume (!arriving[q]);
      end
    end
  end

  // Properties
  always_comb begin
    if (!init && rst_n) begin
      assert (cpl.ready);
      for (int q = 0; q < NumQueues; q++) begin
        assert (inflight[q] == model_inflight[q]);
        assert (JobWidth'(next_job[q] - oldest_job[q]) <= JobWidth'(unsigned'(SlotsPerQueue)));
        assert (head_full[q] == (model_inflight[q] != '0 && oldest_landed[q]));
        if (head_full[q]) begin
          assert (head_record[q].tag == 16'(oldest_job[q]));
          assert (head_record[q].index == oldest_index[q]);
          assert (head_record[q].reserved == '0 && head_record[q].w2_rsvd == '0
                  && head_record[q].w1_rsvd == '0);
        end
      end
    end
  end

  // Invariants that close the induction. Position p of a queue holds the job
  // whose number is p modulo the slot count.

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      for (int slot = 0; slot < SlotsPerQueue; slot++) begin
        behind[q][slot] = PosWidth'(unsigned'(slot)) - PosWidth'(oldest_job[q]);
        job_at[q][slot] = oldest_job[q] + JobWidth'(behind[q][slot]);
        outstanding[q][slot] = SlotCountWidth'(behind[q][slot]) < model_inflight[q];
      end
    end
    in_job = JobWidth'(u_dut.in_result.tag);
    in_pos = PosWidth'(in_job);
  end

  always_comb begin
    if (!init && rst_n) begin
      for (int q = 0; q < NumQueues; q++) begin
        if (!FreeIndex) begin
          assert (SizeWidth'(ring_head[q]) < ring_size);
        end
        assert (u_dut.alloc_ptr[q] == PosWidth'(next_job[q]));
        assert (u_dut.retire_ptr[q] == PosWidth'(oldest_job[q]));
        for (int slot = 0; slot < SlotsPerQueue; slot++) begin
          assert (u_dut.reserved[q][slot] == outstanding[q][slot]);
          assert (u_dut.full[q][slot] == landed[q][slot]);
          if (sent[q][slot] || landed[q][slot]) begin
            assert (outstanding[q][slot] && sent[q][slot]);
          end
          if (outstanding[q][slot]) begin
            assert (u_dut.slot_index[q][slot] == job_index[q][slot]);
          end
          if (landed[q][slot]) begin
            assert (u_dut.slot_result[q][slot].tag == 16'(job_at[q][slot]));
          end
          if (!FreeIndex && outstanding[q][slot]) begin
            assert (SizeWidth'(job_index[q][slot]) < ring_size);
            if (SlotCountWidth'(behind[q][slot]) + 1'b1 < model_inflight[q]) begin
              assert (job_index[q][PosWidth'(unsigned'(slot+1))] ==
                      ring_next(job_index[q][slot], ring_size));
            end else begin
              assert (ring_head[q] == ring_next(job_index[q][slot], ring_size));
            end
          end
          begin
            for (int other = 0; other < SlotsPerQueue; other++) begin
              if (other != slot && outstanding[q][slot] && outstanding[q][other]) begin
                assert (job_index[q][slot] != job_index[q][other]);
              end
            end
          end
          if (sent[q][slot] && !landed[q][slot]) begin
            assert (u_dut.in_valid && u_dut.in_qid == QueueWidth'(unsigned'(q))
                    && in_pos == PosWidth'(unsigned'(slot)));
          end
        end
      end
      if (u_dut.in_valid) begin
        assert (u_dut.in_result.tag == 16'(in_job));
        assert (sent[u_dut.in_qid][in_pos] && !landed[u_dut.in_qid][in_pos]);
        assert (in_job == job_at[u_dut.in_qid][in_pos]);
        assert (u_dut.in_index == job_index[u_dut.in_qid][in_pos]);
      end
    end
  end

  // Reachability
  always_comb begin
    if (!init && rst_n) begin
      cover (retire[1] && model_inflight[1] == SlotLimit
             && oldest_job[1] == JobWidth'(SlotsPerQueue + 1));
      cover (cpl_fire && cpl_qid == 2'd3 && cpl_offset == JobWidth'(SlotsPerQueue - 1)
             && !sent[3][PosWidth'(oldest_job[3])]);
    end
  end
endmodule

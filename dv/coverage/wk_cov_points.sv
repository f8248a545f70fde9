// Cover points of the test plan, bound into wk_fec for the coverage run only
module wk_cov_points
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Completion interface
    input logic cpl_valid,
    input logic cpl_ready,
    input cpl_t cpl_record,

    // Fetch and arbitration
    input logic                  fetch_valid,
    input logic                  fetch_ready,
    input logic [QueueWidth-1:0] fetch_qid,
    input logic [ NumQueues-1:0] eligible,
    input logic [ NumQueues-1:0] strict,
    input logic                  ctx_all_busy,

    // Queue state
    input logic [NumQueues-1:0]      cq_no_room,
    input logic [NumQueues-1:0]      head_full,
    input logic [NumQueues-1:0]      reset_start_busy,
    input logic [NumQueues-1:0]      qreset_req,
    input logic [NumQueues-1:0][3:0] cause_set,
    input logic                      block_idle,

    // Scheduler to the units
    input logic load_start_valid,
    input logic load_start_ready,
    input job_t load_job,
    input logic load_abort,
    input logic load_busy,
    input logic dec_start_valid,
    input logic dec_start_ready,
    input job_t dec_job,
    input logic dec_abort_valid,
    input logic dec_busy,

    // Iteration control
    input logic pass_start,
    input logic odd_stop,
    input logic even_stop,

    // Memories and address generator
    input logic hi_start,
    input logic serialize,
    input logic interleaved,
    input logic conflict,
    input logic commit_write,
    input logic commit_ok,
    input logic commit_cf,

    // Memory port and DMA
    input logic                    rvalid,
    input logic [             1:0] rresp,
    input logic                    bvalid,
    input logic [             1:0] bresp,
    input logic                    desc_abort,
    input logic                    llr_abort,
    input logic                    output_abort,
    input logic                    llr_spare_id,
    input logic                    desc_spare_id,
    input logic [AbandonWidth-1:0] wr_abandoned
);
  logic cpl_fire;
  logic load_fire;
  logic dec_fire;
  logic [KWidth+1:0] load_ncb;
  logic [KWidth+1:0] load_k0;
  logic load_wraps;
  logic busy_at_reset;

  assign cpl_fire = cpl_valid && cpl_ready;
  assign load_fire = load_start_valid && load_start_ready;
  assign dec_fire = dec_start_valid && dec_start_ready;
  // Circular-buffer start of the loaded burst
  assign load_ncb = 3 * (KWidth + 2)'(load_job.k) + 12;
  assign load_k0 = (KWidth + 2)'(load_job.rv) * (load_ncb >> 2);
  assign load_wraps = (load_k0 + (KWidth + 2)'(load_job.e)) > load_ncb;

  // Busy in the cycle before, so the first cycle of a reset still sees it
  always_ff @(posedge clk) begin
    busy_at_reset <= rst_n && !block_idle;
  end

  // Completion status codes
  cp_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_record.status == StatusOk);
  cp_status_crc_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusCrcFail);
  cp_status_desc_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDescInvalid);
  cp_status_table_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusTableInvalid);
  cp_status_dma_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDmaReadError);
  cp_status_dma_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDmaWriteError);
  cp_status_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusTimeout);

  // Field codes of DESC_INVALID
  cp_field_opcode :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDescInvalid && cpl_record.detail == FieldOpcode);
  cp_field_k :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDescInvalid && cpl_record.detail == FieldK);
  cp_field_e :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDescInvalid && cpl_record.detail == FieldE);
  cp_field_rv :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDescInvalid && cpl_record.detail == FieldRv);
  cp_field_max_iter :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDescInvalid && cpl_record.detail == FieldIterations);
  cp_field_harq :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDescInvalid && cpl_record.detail == FieldHarq);
  cp_field_reserved :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDescInvalid && cpl_record.detail == FieldReserved);
  cp_field_address :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDescInvalid && cpl_record.detail == FieldAddress);

  // Completion flags
  cp_flag_sb_discarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.flags[FlagSbDiscarded]);
  cp_flag_il_conflict :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_record.flags[FlagIlConflict]);
  cp_flag_crc_pass :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_fire && cpl_record.flags[FlagCrcPass]);
  cp_flag_writes_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.flags[FlagWritesPending]);

  // Error phases of the built units
  cp_read_error_descriptor :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDmaReadError && cpl_record.detail == PhaseDescriptor);
  cp_read_error_llr :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDmaReadError && cpl_record.detail == PhaseLlrRead);
  cp_write_error_output :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDmaWriteError
      && cpl_record.detail == PhaseOutputWrite);
  cp_timeout_descriptor :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusTimeout && cpl_record.detail == PhaseDescriptor);
  cp_timeout_llr :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusTimeout && cpl_record.detail == PhaseLlrRead);
  cp_timeout_output :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusTimeout && cpl_record.detail == PhaseOutputWrite);

  // A record waits on a full completion ring
  cp_cq_full_q0 :
  cover property (@(posedge clk) disable iff (!rst_n) head_full[0] && cq_no_room[0]);
  cp_cq_full_q1 :
  cover property (@(posedge clk) disable iff (!rst_n) head_full[1] && cq_no_room[1]);
  cp_cq_full_q2 :
  cover property (@(posedge clk) disable iff (!rst_n) head_full[2] && cq_no_room[2]);
  cp_cq_full_q3 :
  cover property (@(posedge clk) disable iff (!rst_n) head_full[3] && cq_no_room[3]);

  // Arbitration and contexts
  cp_strict_over_shared :
  cover property (@(posedge clk) disable iff (!rst_n)
      fetch_valid && fetch_ready && strict[fetch_qid] && ((eligible & ~strict) != '0));
  cp_all_contexts_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_all_busy);
  cp_load_during_decode :
  cover property (@(posedge clk) disable iff (!rst_n) load_busy && dec_busy);

  // Queue reset
  cp_qreset_job_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) reset_start_busy != '0);
  cp_qreset_aborts_load :
  cover property (@(posedge clk) disable iff (!rst_n) load_abort && (qreset_req != '0));
  cp_qreset_aborts_decode :
  cover property (@(posedge clk) disable iff (!rst_n) dec_abort_valid && (qreset_req != '0));
  cp_global_reset_busy :
  cover property (@(posedge clk) !rst_n && busy_at_reset);

  // Interrupt causes, any queue
  cp_cause_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cause_set[0][0] | cause_set[1][0] | cause_set[2][0] | cause_set[3][0]));
  cp_cause_timer :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cause_set[0][1] | cause_set[1][1] | cause_set[2][1] | cause_set[3][1]));
  cp_cause_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cause_set[0][2] | cause_set[1][2] | cause_set[2][2] | cause_set[3][2]));
  cp_cause_reset_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cause_set[0][3] | cause_set[1][3] | cause_set[2][3] | cause_set[3][3]));

  // Rate recovery
  cp_load_rv0 :
  cover property (@(posedge clk) disable iff (!rst_n) load_fire && load_job.rv == 0);
  cp_load_rv1 :
  cover property (@(posedge clk) disable iff (!rst_n) load_fire && load_job.rv == 1);
  cp_load_rv2 :
  cover property (@(posedge clk) disable iff (!rst_n) load_fire && load_job.rv == 2);
  cp_load_rv3 :
  cover property (@(posedge clk) disable iff (!rst_n) load_fire && load_job.rv == 3);
  cp_load_wrapped :
  cover property (@(posedge clk) disable iff (!rst_n) load_fire && load_wraps);

  // Block sizes and iteration limits
  cp_decode_k_min :
  cover property (@(posedge clk) disable iff (!rst_n) dec_fire && dec_job.k == KWidth'(KMin));
  cp_decode_k_max :
  cover property (@(posedge clk) disable iff (!rst_n) dec_fire && dec_job.k == KWidth'(KMax));
  cp_decode_one_iteration :
  cover property (@(posedge clk) disable iff (!rst_n) dec_fire && dec_job.max_iter == 5'd1);
  cp_decode_max_iterations :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && dec_job.max_iter == 5'(MaxIterations));

  // Stopping
  cp_stop_odd_h :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && odd_stop);
  cp_stop_even_h :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && !odd_stop && even_stop);
  cp_stop_limit :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && !odd_stop && !even_stop);

  // Interleaver
  cp_serialized_half :
  cover property (@(posedge clk) disable iff (!rst_n) hi_start && interleaved && serialize);
  cp_serialized_step :
  cover property (@(posedge clk) disable iff (!rst_n) conflict);
  cp_commit_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) commit_write && !commit_ok);
  cp_commit_not_cf :
  cover property (@(posedge clk) disable iff (!rst_n) commit_write && commit_ok && !commit_cf);

  // Memory port
  cp_axi_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && rresp[1]);
  cp_axi_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bresp[1]);
  cp_desc_abort :
  cover property (@(posedge clk) disable iff (!rst_n) desc_abort);
  cp_llr_abort :
  cover property (@(posedge clk) disable iff (!rst_n) llr_abort);
  cp_output_abort :
  cover property (@(posedge clk) disable iff (!rst_n) output_abort);
  cp_desc_spare_id :
  cover property (@(posedge clk) disable iff (!rst_n) desc_spare_id);
  cp_llr_spare_id :
  cover property (@(posedge clk) disable iff (!rst_n) llr_spare_id);
  cp_writes_abandoned :
  cover property (@(posedge clk) disable iff (!rst_n) wr_abandoned != '0);
endmodule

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
    input logic [AbandonWidth-1:0] wr_abandoned,

    // Job identity at fetch and completion
    input logic [RingIndexWidth-1:0] fetch_index,
    input logic                      fetch_done,
    input logic [    QueueWidth-1:0] fetch_done_qid,
    input logic [    QueueWidth-1:0] cpl_qid,
    input logic [RingIndexWidth-1:0] cpl_index,

    // Load results and the HARQ record stream
    input logic                      load_done,
    input status_e                   load_done_status,
    input logic                      load_done_discarded,
    input logic                      record_beat,
    input logic [BeatCountWidth-1:0] record_beat_bytes,

    // Write-back
    input logic    wb_start_valid,
    input logic    wb_start_ready,
    input logic    wb_abort,
    input logic    wb_done,
    input status_e wb_done_status,

    // Encoder
    input logic    enc_result_valid,
    input logic    enc_result_ready,
    input status_e enc_result_status,
    input logic    enc_busy,

    // Abort windows: record read, rate recovery and write-back
    input logic [2:0] rd_state,
    input logic       rd_abort,
    input logic       rec_req_ready,
    input logic [3:0] rr_state,
    input logic       rr_abort_seen,
    input logic [3:0] wb_state,
    input logic       wb_stopping,
    input logic       ro_valid,
    input logic       ro_ready,
    input logic       ro_accepted,
    input logic       wb_req_valid,
    input logic       wb_req_ready,

    // Abort windows: scheduler and descriptor fetch
    input logic                   ready_flushed,
    input logic                   wb_timeout_draining,
    input logic [3:0]             fetch_state,
    input logic                   fetch_qreset
);
  localparam int FetchPtrWidth = 4;
  localparam int FetchDepth = 1 << FetchPtrWidth;

  logic cpl_fire;
  logic load_fire;
  logic dec_fire;
  logic [KWidth+1:0] load_ncb;
  logic [KWidth+1:0] load_k0;
  logic load_wraps;
  logic busy_at_reset;

  // Combining load in progress and the record bytes it has taken
  logic load_combine;
  logic load_aborted;
  logic [KWidth+1:0] load_record_bytes;
  logic [KWidth+1:0] load_record_size;
  logic [31:0] record_taken;
  logic combine_done;

  // Write-back in progress
  logic wb_fire;
  logic wb_aborted;

  // Process interlock: when each job's descriptor arrived and when each process last finished
  logic [31:0] now;
  logic [QueueWidth+RingIndexWidth-1:0] fetch_order[FetchDepth];
  logic [FetchPtrWidth-1:0] fetch_head;
  logic [FetchPtrWidth-1:0] fetch_tail;
  logic [31:0] staged_at[NumQueues][RingSizeMax];
  logic [PidWidth-1:0] job_pid[NumQueues][RingSizeMax];
  logic job_flagged[NumQueues][RingSizeMax];
  logic pid_seen[NumProcesses];
  logic pid_busy[NumProcesses];
  logic [QueueWidth-1:0] pid_qid[NumProcesses];
  logic [RingIndexWidth-1:0] pid_index[NumProcesses];
  logic [31:0] pid_done[NumProcesses];
  logic load_flagged;
  logic interlock_waited;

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

  // Record bytes of the running load, counted up to its done
  assign record_taken = load_record_bytes + (KWidth + 2)'(record_beat ? record_beat_bytes : '0);
  assign combine_done = load_done && load_combine && !load_aborted
      && load_done_status == StatusOk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_combine <= 1'b0;
      load_aborted <= 1'b0;
      load_record_bytes <= '0;
      load_record_size <= '0;
    end else if (load_fire) begin
      load_combine <= load_job.combine;
      load_aborted <= 1'b0;
      load_record_bytes <= '0;
      load_record_size <= (KWidth + 2)'(SbHeaderBytes) + load_ncb;
    end else begin
      if (load_abort) load_aborted <= 1'b1;
      if (record_beat) load_record_bytes <= record_taken[KWidth+1:0];
    end
  end

  // Aborted write-backs
  assign wb_fire = wb_start_valid && wb_start_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) wb_aborted <= 1'b0;
    else if (wb_fire) wb_aborted <= 1'b0;
    else if (wb_abort) wb_aborted <= 1'b1;
  end

  // A flagged job waited on the interlock when it loads before the previous flagged job of its
  // process has handed over its record, or when its descriptor arrived before that record. A
  // queue reset forgets the processes of its jobs, because those jobs never hand over a record.
  assign load_flagged = load_fire && (load_job.combine || load_job.harq);
  assign interlock_waited = load_flagged && pid_seen[load_job.pid] && (pid_busy[load_job.pid]
      || staged_at[load_job.qid][load_job.index] < pid_done[load_job.pid]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      fetch_head <= '0;
      fetch_tail <= '0;
      for (int p = 0; p < NumProcesses; p++) begin
        pid_seen[p] <= 1'b0;
        pid_busy[p] <= 1'b0;
      end
    end else begin
      now <= now + 1;
      if (fetch_valid && fetch_ready) begin
        fetch_order[fetch_tail] <= {fetch_qid, fetch_index};
        fetch_tail <= fetch_tail + 1'b1;
      end
      if (fetch_done && fetch_head != fetch_tail) begin
        staged_at[fetch_order[fetch_head][QueueWidth+RingIndexWidth-1:RingIndexWidth]]
            [fetch_order[fetch_head][RingIndexWidth-1:0]] <= now;
        fetch_head <= fetch_head + 1'b1;
      end
      for (int p = 0; p < NumProcesses; p++) begin
        if (qreset_req[pid_qid[p]]) pid_seen[p] <= 1'b0;
      end
      if (load_fire) begin
        job_pid[load_job.qid][load_job.index] <= load_job.pid;
        job_flagged[load_job.qid][load_job.index] <= load_job.combine || load_job.harq;
      end
      if (load_flagged) begin
        pid_seen[load_job.pid]  <= 1'b1;
        pid_busy[load_job.pid]  <= 1'b1;
        pid_qid[load_job.pid]   <= load_job.qid;
        pid_index[load_job.pid] <= load_job.index;
      end
      if (cpl_fire && job_flagged[cpl_qid][cpl_index]
          && pid_qid[job_pid[cpl_qid][cpl_index]] == cpl_qid
          && pid_index[job_pid[cpl_qid][cpl_index]] == cpl_index) begin
        pid_busy[job_pid[cpl_qid][cpl_index]] <= 1'b0;
        pid_done[job_pid[cpl_qid][cpl_index]] <= now;
      end
    end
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

  // Record phases of the soft-buffer manager
  cp_read_error_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDmaReadError && cpl_record.detail == PhaseRecordRead);
  cp_write_error_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDmaWriteError
      && cpl_record.detail == PhaseRecordWrite);
  cp_timeout_record_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusTimeout && cpl_record.detail == PhaseRecordRead);
  cp_timeout_record_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusTimeout && cpl_record.detail == PhaseRecordWrite);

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

  // Combining loads: record accepted, refused by its header, refused by its CRC-32
  cp_combine_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) combine_done && !load_done_discarded);
  cp_combine_refused_header :
  cover property (@(posedge clk) disable iff (!rst_n)
      combine_done && load_done_discarded && record_taken < 32'(load_record_size));
  cp_combine_refused_crc :
  cover property (@(posedge clk) disable iff (!rst_n)
      combine_done && load_done_discarded && record_taken >= 32'(load_record_size));

  // Write-back
  cp_writeback_started :
  cover property (@(posedge clk) disable iff (!rst_n) wb_fire);
  cp_writeback_completed :
  cover property (@(posedge clk) disable iff (!rst_n)
      wb_done && !wb_aborted && wb_done_status == StatusOk);
  cp_writeback_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) wb_done && wb_aborted);
  cp_writeback_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      wb_done && !wb_aborted && wb_done_status == StatusDmaWriteError);

  // Process interlock
  cp_interlock_wait :
  cover property (@(posedge clk) disable iff (!rst_n) interlock_waited);

  // Encode jobs and their phases
  cp_encode_ok :
  cover property (@(posedge clk) disable iff (!rst_n)
      enc_result_valid && enc_result_ready && enc_result_status == StatusOk);
  cp_encode_with_decode :
  cover property (@(posedge clk) disable iff (!rst_n) enc_busy && dec_busy);
  cp_read_error_payload :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDmaReadError
      && cpl_record.detail == PhasePayloadRead);
  cp_write_error_encoded :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDmaWriteError
      && cpl_record.detail == PhaseEncodedWrite);
  cp_timeout_payload :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusTimeout && cpl_record.detail == PhasePayloadRead);
  cp_timeout_encoded_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusTimeout && cpl_record.detail == PhaseEncodedWrite);

  // Abort windows. The state codes are those of the units' own enumerations.
  localparam logic [2:0] ReadAddr = 3'd1;
  localparam logic [2:0] ReadReq = 3'd2;
  localparam logic [2:0] ReadHeader = 3'd3;
  localparam logic [2:0] ReadFinish = 3'd5;
  localparam logic [3:0] StCheck = 4'd6;
  localparam logic [3:0] WbAbort = 4'd7;
  localparam logic [3:0] FRequest = 4'd1;
  localparam logic [3:0] FSelect = 4'd5;
  localparam logic [3:0] FLookupWait = 4'd7;

  cp_abort_rec_addr :
  cover property (@(posedge clk) disable iff (!rst_n) rd_abort && rd_state == ReadAddr);
  cp_abort_rec_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      rd_abort && rd_state == ReadReq && !rec_req_ready);
  cp_abort_rec_header :
  cover property (@(posedge clk) disable iff (!rst_n) rd_abort && rd_state == ReadHeader);
  cp_abort_rec_finish :
  cover property (@(posedge clk) disable iff (!rst_n) rd_abort && rd_state == ReadFinish);
  cp_abort_rr_verdict :
  cover property (@(posedge clk) disable iff (!rst_n) rr_abort_seen && rr_state == StCheck);
  cp_abort_wb_handshake :
  cover property (@(posedge clk) disable iff (!rst_n) wb_stopping && ro_valid && ro_ready);
  cp_abort_wb_withdraw :
  cover property (@(posedge clk) disable iff (!rst_n) wb_stopping && ro_valid && !ro_ready);
  cp_abort_wb_request :
  cover property (@(posedge clk) disable iff (!rst_n) wb_stopping && wb_req_valid && wb_req_ready);
  cp_abort_wb_unread :
  cover property (@(posedge clk) disable iff (!rst_n)
      wb_state == WbAbort && !ro_accepted && !ro_valid);
  cp_abort_sched_ready :
  cover property (@(posedge clk) disable iff (!rst_n) ready_flushed);
  cp_abort_sched_wb_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) wb_timeout_draining);
  cp_abort_fetch_request :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_qreset && fetch_state == FRequest);
  cp_abort_fetch_select :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_qreset && fetch_state == FSelect);
  cp_abort_fetch_wait :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_qreset && fetch_state == FLookupWait);
endmodule

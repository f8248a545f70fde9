// Cover points of the test plan, bound into wk_fec for the coverage run only
module wk_cov_points
  import wk_pkg::*;
#(
    parameter int NumSiso = 8
) (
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
    input logic    wb_stop,
    input logic    wb_stop_seen,
    input logic    wb_payload_taken,
    input logic    wb_ro_failed,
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
    input logic                   fetch_qreset,

    // Double-binary code: jobs at the encoder, the code of the running decode, the SISO
    // array's half-iterations, boundary ring and a-priori reads, the interleaved walk, the
    // record header and the table commit bank
    input logic                                                enc_start_valid,
    input logic                                                enc_start_ready,
    input job_t                                                enc_job,
    input code_e                                               dec_code,
    input logic                                                siso_hi_start,
    input code_e                                               siso_code,
    input logic  [SegLenWidth-1:0]                             siso_seg_len,
    input logic                                                db_ring_alpha,
    input logic                                                db_ring_beta,
    input logic                                                apr_read,
    input logic  [    NumSiso-1:0][         1:0][ExtWidth-1:0] apr,
    input logic  [    NumSiso-1:0][ExtWidth-1:0]               apr11,
    input logic                                                walk_issue,
    input logic                                                walk_db,
    input logic                                                walk_interleaved,
    input logic                                                walk_odd,
    input logic                                                hdr_code_only,
    input logic                                                commit_bank,

    // Log-MAP mode of the decoder's job, from its start
    input logic siso_job_start,
    input logic siso_log_map,

    // Soft-output export: the read-out's start and end, and the memory port by AXI ID
    input job_t                    ro_job,
    input logic                    ro_record,
    input logic                    awvalid,
    input logic                    awready,
    input logic [  AxiIdWidth-1:0] awid,
    input logic                    bready,
    input logic [  AxiIdWidth-1:0] bid,
    input logic                    rready,
    input logic [  AxiIdWidth-1:0] rid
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
  localparam logic [3:0] WbPayload = 4'd2;
  localparam logic [3:0] WbHdrReq = 4'd4;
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

  // Double-binary code. N = K/2 couples, and the code has a circulation state for N mod 7
  // from 1 to 6.
  logic enc_fire;
  logic [2:0] enc_n_mod7;
  logic [2:0] dec_n_mod7;

  assign enc_fire   = enc_start_valid && enc_start_ready;
  assign enc_n_mod7 = 3'((enc_job.k >> 1) % 7);
  assign dec_n_mod7 = 3'((dec_job.k >> 1) % 7);

  // Couples in the last sub-window of a double-binary half-iteration: the segment holds
  // L' = seg_len/2 couples (K/16 with eight decoders), in sub-windows of 32
  logic [SegLenWidth-1:0] db_couples;
  logic [SegLenWidth-1:0] db_last_couples;

  assign db_couples = siso_seg_len >> 1;
  assign db_last_couples = ((db_couples - 1'b1) % SegLenWidth'(DbSubWindowSteps)) + 1'b1;

  // A symbol a-priori value clip(floor((3|e| + 2)/4), DbAprClip) is clipped when the scaled
  // value would pass DbAprClip, which is |e| >= (4 * DbAprClip + 4) / 3, 78 for R = 58
  localparam int DbClipMagnitude = (4 * DbAprClip + 4) / 3;

  function automatic logic beyond_clip(logic [ExtWidth-1:0] stored);
    logic [ExtWidth-1:0] magnitude;
    magnitude = stored[ExtWidth-1] ? ~stored + 1'b1 : stored;
    return magnitude >= ExtWidth'(DbClipMagnitude);
  endfunction

  logic apr_clipped;

  always_comb begin
    apr_clipped = 1'b0;
    for (int lane = 0; lane < NumSiso; lane++) begin
      if (beyond_clip(apr[lane][0]) || beyond_clip(apr[lane][1]) || beyond_clip(apr11[lane])) begin
        apr_clipped = 1'b1;
      end
    end
  end

  // Code of the job in the load and in the decoder, and a load whose record header was
  // refused for its CODE flag alone
  code_e load_code;
  logic  load_code_refused;
  logic  db_running;
  logic  binary_running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_code <= CodeBinary;
      load_code_refused <= 1'b0;
    end else if (load_fire) begin
      load_code <= load_job.code;
      load_code_refused <= 1'b0;
    end else if (hdr_code_only) begin
      load_code_refused <= 1'b1;
    end
  end

  assign db_running = (load_busy && load_code == CodeDoubleBinary)
      || (dec_busy && dec_code == CodeDoubleBinary);
  assign binary_running = (load_busy && load_code == CodeBinary)
      || (dec_busy && dec_code == CodeBinary);

  // N mod 7 of a double-binary encode at the encoder and of a double-binary decode at the
  // decoder
  cp_db_encode_n7_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      enc_fire && enc_job.code == CodeDoubleBinary && enc_n_mod7 == 3'd1);
  cp_db_encode_n7_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      enc_fire && enc_job.code == CodeDoubleBinary && enc_n_mod7 == 3'd2);
  cp_db_encode_n7_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      enc_fire && enc_job.code == CodeDoubleBinary && enc_n_mod7 == 3'd3);
  cp_db_encode_n7_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      enc_fire && enc_job.code == CodeDoubleBinary && enc_n_mod7 == 3'd4);
  cp_db_encode_n7_5 :
  cover property (@(posedge clk) disable iff (!rst_n)
      enc_fire && enc_job.code == CodeDoubleBinary && enc_n_mod7 == 3'd5);
  cp_db_encode_n7_6 :
  cover property (@(posedge clk) disable iff (!rst_n)
      enc_fire && enc_job.code == CodeDoubleBinary && enc_n_mod7 == 3'd6);
  cp_db_decode_n7_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && dec_job.code == CodeDoubleBinary && dec_n_mod7 == 3'd1);
  cp_db_decode_n7_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && dec_job.code == CodeDoubleBinary && dec_n_mod7 == 3'd2);
  cp_db_decode_n7_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && dec_job.code == CodeDoubleBinary && dec_n_mod7 == 3'd3);
  cp_db_decode_n7_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && dec_job.code == CodeDoubleBinary && dec_n_mod7 == 3'd4);
  cp_db_decode_n7_5 :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && dec_job.code == CodeDoubleBinary && dec_n_mod7 == 3'd5);
  cp_db_decode_n7_6 :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && dec_job.code == CodeDoubleBinary && dec_n_mod7 == 3'd6);

  // Last sub-window of a double-binary half-iteration
  cp_db_last_sw4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      siso_hi_start && siso_code == CodeDoubleBinary && db_last_couples == SegLenWidth'(4));
  cp_db_last_sw8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      siso_hi_start && siso_code == CodeDoubleBinary && db_last_couples == SegLenWidth'(8));
  cp_db_last_sw16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      siso_hi_start && siso_code == CodeDoubleBinary && db_last_couples == SegLenWidth'(16));
  cp_db_last_sw28 :
  cover property (@(posedge clk) disable iff (!rst_n)
      siso_hi_start && siso_code == CodeDoubleBinary && db_last_couples == SegLenWidth'(28));

  // Boundary ring from the previous iteration: decoder 0's alpha at couple 0 from the last
  // decoder, the last decoder's beta at couple N from decoder 0
  cp_db_ring_alpha :
  cover property (@(posedge clk) disable iff (!rst_n) db_ring_alpha);
  cp_db_ring_beta :
  cover property (@(posedge clk) disable iff (!rst_n) db_ring_beta);

  // A-priori value of a double-binary symbol clipped to DbAprClip
  cp_db_apr_clip :
  cover property (@(posedge clk) disable iff (!rst_n) apr_read && apr_clipped);

  // A/B swap of an interleaved double-binary step, on odd couples, and an even one unswapped
  cp_db_ab_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_issue && walk_db && walk_interleaved && walk_odd);
  cp_db_ab_no_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_issue && walk_db && walk_interleaved && !walk_odd);

  // A combining load whose record was refused for its CODE flag alone ends with SB_DISCARDED
  cp_db_discard_code :
  cover property (@(posedge clk) disable iff (!rst_n)
      combine_done && load_done_discarded && load_code_refused);

  // A table commit to each bank while a job of the other code loads or decodes
  cp_db_commit_binary_bank :
  cover property (@(posedge clk) disable iff (!rst_n) commit_write && !commit_bank && db_running);
  cp_db_commit_db_bank :
  cover property (@(posedge clk) disable iff (!rst_n) commit_write && commit_bank && binary_running);

  // Early termination of a double-binary decode on decoder 1 (odd half-iterations) and on
  // decoder 2 (even half-iterations)
  cp_db_stop_dec1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass_start && dec_code == CodeDoubleBinary && !odd_stop && even_stop);
  cp_db_stop_dec2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass_start && dec_code == CodeDoubleBinary && odd_stop);

  // Log-MAP mode. A symbol a-priori value of a log-MAP job is clipped to DbAprClipLogMap when
  // |e| >= (4 * DbAprClipLogMap + 4) / 3.
  localparam int LmClipMagnitude = (4 * DbAprClipLogMap + 4) / 3;

  function automatic logic beyond_lm_clip(logic [ExtWidth-1:0] stored);
    logic [ExtWidth-1:0] magnitude;
    magnitude = stored[ExtWidth-1] ? ~stored + 1'b1 : stored;
    return magnitude >= ExtWidth'(LmClipMagnitude);
  endfunction

  logic lm_apr_clipped;

  always_comb begin
    lm_apr_clipped = 1'b0;
    for (int lane = 0; lane < NumSiso; lane++) begin
      if (beyond_lm_clip(apr[lane][0]) || beyond_lm_clip(apr[lane][1])
          || beyond_lm_clip(apr11[lane])) begin
        lm_apr_clipped = 1'b1;
      end
    end
  end

  // Mode of the previous job on the decoders
  logic last_mode_valid;
  logic last_log_map;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_mode_valid <= 1'b0;
      last_log_map <= 1'b0;
    end else if (siso_job_start) begin
      last_mode_valid <= 1'b1;
      last_log_map <= siso_log_map;
    end
  end

  cp_lm_binary_half :
  cover property (@(posedge clk) disable iff (!rst_n)
      siso_hi_start && siso_log_map && siso_code == CodeBinary);
  cp_lm_db_half :
  cover property (@(posedge clk) disable iff (!rst_n)
      siso_hi_start && siso_log_map && siso_code == CodeDoubleBinary);
  cp_lm_to_max_log :
  cover property (@(posedge clk) disable iff (!rst_n)
      siso_job_start && last_mode_valid && last_log_map && !siso_log_map);
  cp_lm_from_max_log :
  cover property (@(posedge clk) disable iff (!rst_n)
      siso_job_start && last_mode_valid && !last_log_map && siso_log_map);
  cp_lm_db_apr_clip :
  cover property (@(posedge clk) disable iff (!rst_n) apr_read && siso_log_map && lm_apr_clipped);
  cp_lm_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass_start && siso_log_map && (odd_stop || even_stop));
  cp_lm_abort :
  cover property (@(posedge clk) disable iff (!rst_n) dec_abort_valid && dec_busy && siso_log_map);
  cp_field_log_map :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDescInvalid && cpl_record.detail == FieldLogMap);

  // Soft-output export. Client c owns AXI IDs 2c and 2c + 1: the LLR read is read client 2,
  // the record write-back write client 2 and the soft output write client 4.
  localparam int LlrReadClient = 2;
  localparam int RecordWriteClient = 2;
  localparam int SoftWriteClient = 4;
  localparam int SoftLateBursts = 8;

  logic ro_fire;
  logic aw_fire;
  logic b_fire;
  logic r_fire;
  logic soft_b;
  logic record_b;
  logic llr_r;

  assign ro_fire = wb_start_valid && wb_start_ready;
  assign aw_fire = awvalid && awready;
  assign b_fire = bvalid && bready;
  assign r_fire = rvalid && rready;
  assign soft_b = b_fire && (bid >> 1) == AxiIdWidth'(SoftWriteClient);
  assign record_b = b_fire && (bid >> 1) == AxiIdWidth'(RecordWriteClient);
  assign llr_r = r_fire && (rid >> 1) == AxiIdWidth'(LlrReadClient);

  // Export read-out from its start to its done, with what it writes and whether it re-reads
  // the burst, and the soft-output responses that came back OKAY since it started
  logic ro_export;
  logic ro_shared;
  logic ro_combine;
  logic ro_export_q;
  logic [15:0] soft_okay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ro_export <= 1'b0;
      ro_shared <= 1'b0;
      ro_combine <= 1'b0;
      soft_okay <= '0;
    end else if (ro_fire) begin
      ro_export <= ro_job.export_soft;
      ro_shared <= ro_job.export_soft && ro_record;
      ro_combine <= ro_job.export_soft && ro_job.combine;
      soft_okay <= '0;
    end else begin
      if (wb_done) begin
        ro_export  <= 1'b0;
        ro_shared  <= 1'b0;
        ro_combine <= 1'b0;
      end
      if (soft_b && !bresp[1] && soft_okay != '1) soft_okay <= soft_okay + 1'b1;
    end
  end

  // Sampled before the reset, so its first cycle still sees the read-out
  always_ff @(posedge clk) begin
    ro_export_q <= rst_n && ro_export;
  end

  // A soft-output byte at a position whose stored and burst LLRs saturated when combined,
  // matched against the model. Only the testbench knows the stored LLRs, so its scoreboard
  // counts these bytes. The scoreboard may raise its count in the same time step as the
  // clock edge, so the count is taken through two flops and the point compares those.
  int saturated_count;
  int saturated_seen;

  always_ff @(posedge clk) begin
    saturated_count <= wk_top_pkg::se_saturated_checked;
    saturated_seen  <= saturated_count;
  end

  // Soft-output bursts still open on each of the client's two IDs
  logic [7:0] soft_open[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_open[0] <= '0;
      soft_open[1] <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        soft_open[slot] <= soft_open[slot]
            + 8'(aw_fire && awid == AxiIdWidth'(2 * SoftWriteClient + slot))
            - 8'(b_fire && bid == AxiIdWidth'(2 * SoftWriteClient + slot));
      end
    end
  end

  // Combining load of an export job, for the repeated walk
  logic load_export;

  always_ff @(posedge clk) begin
    if (!rst_n) load_export <= 1'b0;
    else if (load_fire) load_export <= load_job.export_soft;
  end

  // Export decodes of each code and mode
  cp_se_binary_max_log :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && dec_job.export_soft && dec_job.code == CodeBinary && !dec_job.log_map);
  cp_se_binary_log_map :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && dec_job.export_soft && dec_job.code == CodeBinary && dec_job.log_map);
  cp_se_db_max_log :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && dec_job.export_soft && dec_job.code == CodeDoubleBinary && !dec_job.log_map);
  cp_se_db_log_map :
  cover property (@(posedge clk) disable iff (!rst_n)
      dec_fire && dec_job.export_soft && dec_job.code == CodeDoubleBinary && dec_job.log_map);

  // Read-outs that combine, that write a record as well, and a saturated soft-output byte of
  // a combining read-out
  cp_se_combine :
  cover property (@(posedge clk) disable iff (!rst_n)
      ro_fire && ro_job.export_soft && ro_job.combine);
  cp_se_combine_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) saturated_count != saturated_seen);
  cp_se_with_writeback :
  cover property (@(posedge clk) disable iff (!rst_n)
      ro_fire && ro_job.export_soft && ro_record);

  // Errors in the read-out: on the first and on a later soft-output burst, on a record burst
  // of a shared read-out and on the re-read of a combining one
  cp_se_soft_error_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      ro_export && soft_b && bresp[1] && soft_okay == '0);
  cp_se_soft_error_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      ro_export && soft_b && bresp[1] && soft_okay >= 16'(SoftLateBursts));
  cp_se_record_error_shared :
  cover property (@(posedge clk) disable iff (!rst_n) ro_shared && record_b && bresp[1]);
  cp_se_reread_error :
  cover property (@(posedge clk) disable iff (!rst_n) ro_combine && llr_r && rresp[1]);
  cp_se_write_error_soft :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDmaWriteError
      && cpl_record.detail == PhaseSoftOutput);
  cp_se_read_error_readout :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDmaReadError && cpl_record.detail == PhaseLlrRead
      && cpl_record.half_iters != '0);

  // A held soft-output response: the client goes on on its other ID, and the job behind
  // both retired IDs times out in phase 10
  cp_se_soft_spare_id :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_fire && (awid >> 1) == AxiIdWidth'(SoftWriteClient) && soft_open[!awid[0]] != '0);
  cp_se_timeout_soft :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusTimeout && cpl_record.detail == PhaseSoftOutput);

  // Resets in mid read-out
  cp_se_qreset_readout :
  cover property (@(posedge clk) disable iff (!rst_n) ro_export && (qreset_req != '0));
  cp_se_global_reset_readout :
  cover property (@(posedge clk) !rst_n && ro_export_q);

  // A read-out stopped by its job's error: with soft-output bursts on the port, with its
  // record payload cut, and a header written after a stop or a read-out error that came
  // once the payload was whole
  cp_ro_stop_soft_open :
  cover property (@(posedge clk) disable iff (!rst_n)
      wb_stop && (soft_open[0] != '0 || soft_open[1] != '0));
  cp_ro_stop_payload :
  cover property (@(posedge clk) disable iff (!rst_n)
      wb_stop && wb_state == WbPayload && !wb_payload_taken);
  cp_ro_header_after_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      wb_state == WbHdrReq && wb_req_valid && wb_req_ready && (wb_stop_seen || wb_ro_failed));

  // EXPORT on an encode job, and a repeated walk after a CRC-32 mismatch of an export job
  cp_field_export :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_fire && cpl_record.status == StatusDescInvalid && cpl_record.detail == FieldExport);
  cp_se_walk_repeat :
  cover property (@(posedge clk) disable iff (!rst_n)
      combine_done && load_export && load_done_discarded
      && record_taken >= 32'(load_record_size));
endmodule

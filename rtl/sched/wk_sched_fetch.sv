// Descriptor fetch and validation of the scheduler. We read one 64-byte descriptor at a
// time into the context that the scheduler reserved for it, check the fields in the
// order of their codes over three pipeline steps, and look the interleaver entry up in the
// bank of the job's code. The result is a job to stage, a record, or a drop on queue reset.
module wk_sched_fetch
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Context reserved by the scheduler at the fetch transfer
    input  logic                      start,
    input  logic [      CtxWidth-1:0] start_ctx,
    input  logic [    QueueWidth-1:0] start_qid,
    input  logic [     AddrWidth-1:0] start_addr,
    input  logic [RingIndexWidth-1:0] start_index,
    output logic                      idle,
    output logic [    QueueWidth-1:0] cur_qid,
    output logic                      read_done,

    input logic [WdogWidth-1:0] wdog_limit,
    input logic [         31:0] sb_stride,
    input logic [NumQueues-1:0] qreset_req,

    wk_dma_rd_if.client desc_rd,
    wk_tbl_if.sched     tbl,

    // Outcome, one cycle
    output logic                   fin_valid,
    output logic    [CtxWidth-1:0] fin_ctx,
    output logic                   fin_drop,
    output logic                   fin_record,
    output job_t                   fin_job,
    output status_e                fin_status,
    output logic    [         7:0] fin_detail
);
  localparam int DescBeats = DescBytes / BeatBytes;
  localparam int SumWidth = AddrWidth + 1;
  localparam int ProductWidth = KWidth + 4;

  typedef enum logic [3:0] {
    FIdle,
    FRequest,
    FData,
    FSums,
    FChecks,
    FSelect,
    FLookup,
    FLookupWait,
    FFinish,
    FAbort
  } fstate_e;

  fstate_e state;
  logic [CtxWidth-1:0] ctx;
  logic [QueueWidth-1:0] qid;
  logic [RingIndexWidth-1:0] index;
  logic [DescBeats-1:0][AxiDataWidth-1:0] raw;
  logic [$clog2(DescBeats+1)-1:0] beats;
  desc_t desc;
  logic read_error;
  logic timed_out;
  logic drop;
  logic [WdogWidth-1:0] wdog;
  logic waiting;
  logic wdog_count;
  logic wdog_expire;
  logic [KWidth-1:0] payload_bytes;
  logic [EWidth-3:0] encoded_bytes;

  // Pipelined checks
  logic is_decode;
  logic [ProductWidth-1:0] e_times5;
  logic [ProductWidth-1:0] k_times6;
  logic [KWidth+1:0] ncb;
  logic [SumWidth-1:0] in_end;
  logic [SumWidth-1:0] out_end;
  logic [11:1] bad;
  field_e field;
  il_entry_t entry;
  logic entry_cf;
  logic entry_ok;

  assign desc = desc_t'(raw);
  assign payload_bytes = (desc.k - KWidth'(unsigned'(24))) >> 3;
  assign encoded_bytes = (EWidth - 2)'(desc.e[EWidth-1:3]) + (EWidth - 2)'(desc.e[2:0] != '0);
  assign idle = (state == FIdle);
  assign cur_qid = qid;

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FIdle;
      ctx <= '0;
      qid <= '0;
      index <= '0;
      beats <= '0;
      read_error <= 1'b0;
      timed_out <= 1'b0;
      drop <= 1'b0;
      desc_rd.req_valid <= 1'b0;
      desc_rd.abort <= 1'b0;
      tbl.lk_valid <= 1'b0;
      read_done <= 1'b0;
    end else begin
      desc_rd.abort <= 1'b0;
      tbl.lk_valid <= 1'b0;
      // The descriptor's bytes are in, or its read was given up
      read_done <= (state == FData && (qreset_req[qid] || wdog_expire ||
                                       (desc_rd.dat_valid && desc_rd.dat_last))) ||
          (state == FAbort) || (state == FRequest && wdog_expire);
      case (state)
        FIdle: begin
          read_error <= 1'b0;
          timed_out <= 1'b0;
          drop <= 1'b0;
          beats <= '0;
          if (start) begin
            state <= FRequest;
            ctx <= start_ctx;
            qid <= start_qid;
            index <= start_index;
            desc_rd.req_valid <= 1'b1;
          end
        end
        FRequest: begin
          if (qreset_req[qid]) begin
            drop <= 1'b1;
          end
          if (desc_rd.req_ready) begin
            desc_rd.req_valid <= 1'b0;
            state <= (drop || qreset_req[qid]) ? FAbort : FData;
          end else if (wdog_expire) begin
            // The client never took the request, so it is withdrawn with nothing to abort
            desc_rd.req_valid <= 1'b0;
            timed_out <= 1'b1;
            state <= FFinish;
          end
        end
        FData: begin
          if (qreset_req[qid] || wdog_expire) begin
            desc_rd.abort <= 1'b1;
            drop <= qreset_req[qid];
            timed_out <= !qreset_req[qid];
            state <= FFinish;
          end else if (desc_rd.dat_valid) begin
            if (desc_rd.dat_error) begin
              read_error <= 1'b1;
            end else begin
              beats <= beats + 1'b1;
            end
            if (desc_rd.dat_last) begin
              state <= FSums;
            end
          end
        end
        FAbort: begin
          desc_rd.abort <= 1'b1;
          state <= FFinish;
        end
        FSums:
        state <= (read_error || beats != $bits(beats)'(unsigned'(DescBeats))) ? FFinish : FChecks;
        FChecks: state <= FSelect;
        FSelect: begin
          if (qreset_req[qid]) begin
            drop  <= 1'b1;
            state <= FFinish;
          end else if (bad != '0) begin
            state <= FFinish;
          end else begin
            tbl.lk_valid <= 1'b1;
            state <= FLookup;
          end
        end
        FLookup: state <= FLookupWait;
        FLookupWait: begin
          if (tbl.lk_done) begin
            state <= FFinish;
          end
        end
        FFinish: state <= FIdle;
        default: state <= FIdle;
      endcase
    end
  end

  assign desc_rd.req_len   = XferLenWidth'(DescBytes);
  assign desc_rd.dat_ready = 1'b1;

  always_ff @(posedge clk) begin
    if (state == FIdle && start) begin
      desc_rd.req_addr <= start_addr;
    end
  end

  // Descriptor words
  always_ff @(posedge clk) begin
    if (state == FData && desc_rd.dat_valid && !desc_rd.dat_error && beats < $bits(
            beats
        )'(unsigned'(DescBeats))) begin
      raw[beats[0]] <= desc_rd.dat_data;
    end
  end

  // Step 1: products and buffer ends
  always_ff @(posedge clk) begin
    if (state == FSums) begin
      is_decode <= (desc.opcode == OpDecode);
      e_times5 <= ProductWidth'({desc.e, 2'b00}) + ProductWidth'(desc.e);
      k_times6 <= ProductWidth'({desc.k, 2'b00}) + ProductWidth'({desc.k, 1'b0});
      ncb <= (KWidth + 2)'(desc.k) + (KWidth + 2)'({desc.k, 1'b0}) +  // 3K+12, or 3K for CODE
          (desc.code ? '0 : (KWidth + 2)'(unsigned'(NumTail)));
      if (desc.opcode == OpDecode) begin
        in_end  <= SumWidth'({desc.in_addr_hi, desc.in_addr_lo}) + SumWidth'(desc.e);
        out_end <= SumWidth'({desc.out_addr_hi, desc.out_addr_lo}) + SumWidth'(payload_bytes);
      end else begin
        in_end  <= SumWidth'({desc.in_addr_hi, desc.in_addr_lo}) + SumWidth'(payload_bytes);
        out_end <= SumWidth'({desc.out_addr_hi, desc.out_addr_lo}) + SumWidth'(encoded_bytes);
      end
    end
  end

  // Step 1 of the circulation check. K is a multiple of 448 when K/64 is a multiple of 7,
  // which is when the sum of its octal digits is (8 = 1 mod 7). A valid K gives K/64 from 4
  // to 128, whose digit sum is at most 3 + 7 + 7 = 17, so the multiples are the sums 7 and
  // 14. An invalid K fails field code 2 first.
  logic [KWidth-7:0] k64;
  logic [4:0] k64_digits;
  logic no_circulation;

  assign k64 = desc.k[KWidth-1:6];
  assign k64_digits = 5'(k64[KWidth-7:6]) + 5'(k64[5:3]) + 5'(k64[2:0]);

  always_ff @(posedge clk) begin
    if (state == FSums) begin
      no_circulation <= (k64_digits == 5'd7) || (k64_digits == 5'd14);
    end
  end

  // Step 1 of the soft-output address check. Only a decode with EXPORT reads the sum.
  logic [SumWidth-1:0] soft_end;

  always_ff @(posedge clk) begin
    if (state == FSums && desc.export_soft) begin
      soft_end <= SumWidth'({desc.soft_addr_hi, desc.soft_addr_lo}) + SumWidth'(desc.e);
    end
  end

  // Step 2: one flag per field code. Words 8 and 9 hold SOFT_ADDR only in a decode with EXPORT.
  logic soft_export;

  assign soft_export = is_decode && desc.export_soft;

  always_ff @(posedge clk) begin
    if (state == FChecks) begin
      bad[FieldOpcode] <= (desc.opcode != OpDecode) && (desc.opcode != OpEncode);
      bad[FieldK] <= (desc.k < KWidth'(unsigned'(KMin))) || (desc.k > KWidth'(unsigned'(KMax))) ||
          (desc.k[5:0] != '0);
      bad[FieldE] <= (e_times5 < k_times6) || ((KWidth + 2)'(desc.e) > ncb);
      bad[FieldRv] <= (desc.rv > 4'd3);
      bad[FieldIterations] <= is_decode && ((desc.max_iter == '0) ||
          (desc.max_iter > 5'(unsigned'(MaxIterations))));
      bad[FieldHarq] <= (desc.combine || desc.harq) &&
          (!is_decode || sb_stride < unsigned'(SbStrideMin));
      bad[FieldReserved] <= (desc.w0_rsvd_lo != '0) || (desc.w0_rsvd_mid != '0) ||
          (desc.w0_rsvd_hi != '0) || (desc.w1_rsvd != '0) || (desc.w2_rsvd != '0) ||
          (desc.w3_rsvd != '0) || (desc.in_addr_rsvd != '0) || (desc.out_addr_rsvd != '0) ||
          (desc.soft_addr_rsvd != '0) || (desc.reserved != '0) || (!soft_export &&
          ((desc.soft_addr_lo != '0) || (desc.soft_addr_hi != '0)));
      bad[FieldAddress] <= (in_end[AddrWidth] && in_end[AddrWidth-1:0] != '0) ||
          (out_end[AddrWidth] && out_end[AddrWidth-1:0] != '0) ||
          (soft_export && soft_end[AddrWidth] && soft_end[AddrWidth-1:0] != '0);
      bad[FieldCirculation] <= desc.code && no_circulation;
      bad[FieldLogMap] <= !is_decode && desc.log_map;
      bad[FieldExport] <= !is_decode && desc.export_soft;
    end
  end

  // First failing field in code order
  always_comb begin
    field = FieldNone;
    for (int code = 11; code >= 1; code--) begin
      if (bad[code]) field = field_e'(code);
    end
  end

  assign tbl.lk_index = TableIndexWidth'((desc.k >> 6) - 1'b1);
  assign tbl.lk_bank = desc.code;

  always_ff @(posedge clk) begin
    if (state == FLookupWait && tbl.lk_done) begin
      entry <= tbl.lk_entry;
      entry_ok <= tbl.lk_ok;
      entry_cf <= tbl.lk_cf;
    end
  end

  // Watchdog: consecutive cycles with descriptor bursts out and no beat back, or with the
  // request refused by an idle client, which then has both AXI IDs retired. A reset request
  // is not timed, because the reset drops it once the client takes it.
  assign waiting = ((state == FData) && desc_rd.axi_pending && !desc_rd.axi_beat) ||
      ((state == FRequest) && !drop && !qreset_req[qid] && desc_rd.req_valid &&
       !desc_rd.req_ready && !desc_rd.busy);
  assign wdog_count = waiting && (wdog_limit != '0);
  assign wdog_expire = wdog_count && (wdog >= wdog_limit - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || !wdog_count) begin
      wdog <= '0;
    end else begin
      wdog <= wdog + 1'b1;
    end
  end

  // Outcome
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fin_valid <= 1'b0;
    end else begin
      fin_valid <= (state == FFinish);
    end
  end

  always_ff @(posedge clk) begin
    fin_ctx <= ctx;
    fin_drop <= drop || qreset_req[qid];
    fin_job.ctx <= ctx;
    fin_job.qid <= qid;
    fin_job.index <= index;
    fin_job.tag <= (read_error || timed_out) ? 16'd0 : desc.tag;
    fin_job.opcode <= opcode_e'(desc.opcode);
    fin_job.code <= code_e'(desc.code);
    fin_job.log_map <= desc.log_map;
    fin_job.export_soft <= desc.export_soft;
    fin_job.combine <= desc.combine;
    fin_job.harq <= desc.harq;
    fin_job.ndi <= desc.ndi;
    fin_job.early_term <= desc.early_term;
    fin_job.max_iter <= desc.max_iter;
    fin_job.rv <= desc.rv[1:0];
    fin_job.k <= desc.k;
    fin_job.e <= desc.e;
    fin_job.pid <= desc.pid;
    fin_job.seq <= desc.seq;
    fin_job.in_addr <= {desc.in_addr_hi, desc.in_addr_lo};
    fin_job.out_addr <= {desc.out_addr_hi, desc.out_addr_lo};
    fin_job.soft_addr <= {desc.soft_addr_hi, desc.soft_addr_lo};
    fin_job.entry <= entry;
    fin_job.entry_cf <= entry_cf;
    if (read_error) begin
      fin_record <= 1'b1;
      fin_status <= StatusDmaReadError;
      fin_detail <= PhaseDescriptor;
    end else if (timed_out) begin
      fin_record <= 1'b1;
      fin_status <= StatusTimeout;
      fin_detail <= PhaseDescriptor;
    end else if (bad != '0) begin
      fin_record <= 1'b1;
      fin_status <= StatusDescInvalid;
      fin_detail <= field;
    end else if (!entry_ok) begin
      fin_record <= 1'b1;
      fin_status <= StatusTableInvalid;
      fin_detail <= FieldNone;
    end else begin
      fin_record <= 1'b0;
      fin_status <= StatusOk;
      fin_detail <= FieldNone;
    end
  end
endmodule

// Read-out of a decoded job: the HARQ record write-back, the soft output, or both from one
// walk. Rate recovery reads the input buffer back in circular-buffer order, writes the soft
// output on its own client and hands us eight-byte words, which we pack into beats of the
// payload write at record + 32 while the CRC-32 runs beside it. The header goes out last,
// once the payload write has its responses, so a write-back cut short leaves a header that
// no longer matches. The first error of either write or of the burst read stops both, and so
// does a stop of the job from the scheduler. A stop waits for the writes already issued, and
// a payload that was handed over whole still gets its header. Only an abort drops them.
module wk_sb_write
  import wk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [AddrWidth-1:0] base,
    input logic [         31:0] stride,

    wk_wb_if.unit       wb,
    wk_sb_if.sb         sb,
    wk_dma_wr_if.client rec_wr
);
  localparam int CrcWidth = 32;
  localparam int WordWidth = 64;
  localparam int CarryWidth = 32;
  localparam int HeaderWords = 3;
  localparam int BeatWords = AxiDataWidth / WordWidth;
  localparam int SlotWidth = $clog2(BeatWords + 1);

  typedef enum logic [3:0] {
    WbIdle,
    WbAddr,
    WbPayload,
    WbPayloadWait,
    WbHdrReq,
    WbHdrData,
    WbHdrWait,
    WbAbort,
    WbStop,
    WbSoft,
    WbDone
  } wb_state_e;

  wb_state_e state;

  // Job fields
  logic [PidWidth-1:0] job_pid;
  logic [KWidth-1:0] job_k;
  logic job_ndi;
  logic [SeqWidth-1:0] job_seq;
  logic job_buf;
  code_e job_code;
  logic job_record;
  logic job_export;
  logic job_combine;
  logic [EWidth-1:0] job_e;
  logic [1:0] job_rv;
  logic [AddrWidth-1:0] job_in_addr;
  logic [AddrWidth-1:0] job_soft_addr;

  logic addr_valid;
  logic [AddrWidth-1:0] rec_addr;
  logic [AddrWidth-1:0] hdr_addr;
  logic [AxiDataWidth-1:0] header;
  logic [1:0][WordWidth-1:0] header_words;

  // Progress flags
  logic ro_accepted;
  logic ro_ended;
  logic released_sent;
  logic record_sent;
  logic words_done;
  logic payload_taken;
  logic abort_seen;
  logic drain_wait;
  logic done_now;
  logic abort_now;
  logic stopping;
  logic stop_seen;
  logic stop_req;
  status_e status;

  // Errors of the read-out
  logic rec_error_now;
  logic so_failed;
  logic rb_failed;
  logic ro_failed;
  logic halting;
  logic rec_pending;
  logic rec_waiting;

  // Beat assembly
  logic word_take;
  logic [BeatWords-1:0][WordWidth-1:0] acc_words;
  logic [SlotWidth-1:0] acc_count;
  logic [BeatCountWidth-1:0] acc_bytes;
  logic acc_last;
  logic acc_complete;
  logic out_free;
  logic move;
  logic [SlotWidth-1:0] slot;

  // CRC
  logic [CrcWidth-1:0] crc_state;
  logic [CrcWidth-1:0] crc_next;
  logic [WordWidth-1:0] crc_data;
  logic [CarryWidth-1:0] carry;
  logic carry_full;
  logic [CrcWidth-1:0] crc_tail_next;
  logic [1:0] hdr_word;
  logic hdr_hashing;

  wk_sb_addr u_addr (
      .clk   (clk),
      .rst_n (rst_n),
      .start (wb.start_valid && wb.start_ready),
      .pid   (wb.job.pid),
      .base  (base),
      .stride(stride),
      .valid (addr_valid),
      .addr  (rec_addr)
  );

  assign wb.start_ready = (state == WbIdle);

  always_ff @(posedge clk) begin
    if (wb.start_valid && wb.start_ready) begin
      job_pid <= wb.job.pid;
      job_k   <= wb.job.k;
      job_ndi <= wb.job.ndi;
      job_seq <= wb.job.seq;
      job_buf <= wb.buf_sel;
      job_code <= wb.job.code;
      job_record <= wb.record;
      job_export <= wb.job.export_soft;
      job_combine <= wb.job.combine;
      job_e <= wb.job.e;
      job_rv <= wb.job.rv;
      job_in_addr <= wb.job.in_addr;
      job_soft_addr <= wb.job.soft_addr;
    end
    if (addr_valid) begin
      hdr_addr <= rec_addr;
    end
  end

  // Header bytes 0 to 27, CRC-32 in bytes 28 to 31
  assign header_words[0] = {16'(job_k), 6'd0, job_code, job_ndi, job_pid, SbMagic};
  assign header_words[1] = WordWidth'(job_seq);
  assign header = {~crc_state, 96'd0, header_words[1], header_words[0]};

  // Read-out start, taken by rate recovery ahead of any load
  assign sb.ro_buf = job_buf;
  assign sb.ro_k = job_k;
  assign sb.ro_code = job_code;
  assign sb.ro_record = job_record;
  assign sb.ro_export = job_export;
  assign sb.ro_combine = job_combine;
  assign sb.ro_e = job_e;
  assign sb.ro_rv = job_rv;
  assign sb.ro_in_addr = job_in_addr;
  assign sb.ro_soft_addr = job_soft_addr;

  // Words from the read-out, four to a beat
  assign sb.wb_ready = (state == WbPayload) && !hdr_hashing && (!acc_complete || move);
  assign word_take = sb.wb_valid && sb.wb_ready;
  assign acc_complete = (acc_count == SlotWidth'(BeatWords)) || acc_last;
  assign out_free = !rec_wr.dat_valid || rec_wr.dat_ready;
  assign move = acc_complete && out_free && (state == WbPayload);
  assign slot = move ? '0 : acc_count;

  always_ff @(posedge clk) begin
    if (!rst_n || state == WbIdle) begin
      acc_count <= '0;
      acc_bytes <= '0;
      acc_last  <= 1'b0;
    end else if (word_take) begin
      acc_count <= slot + 1'b1;
      acc_bytes <= (move ? '0 : acc_bytes) + BeatCountWidth'(sb.wb_count);
      acc_last  <= sb.wb_last;
    end else if (move) begin
      acc_count <= '0;
      acc_bytes <= '0;
      acc_last  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (word_take) begin
      acc_words[slot[1:0]] <= sb.wb_data;
    end
  end

  // Beat offered to the record write client, the header beat last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_wr.dat_valid <= 1'b0;
    end else if (stopping || halting || state == WbStop) begin
      rec_wr.dat_valid <= 1'b0;
    end else if (move) begin
      rec_wr.dat_valid <= 1'b1;
    end else if (state == WbHdrData && !rec_wr.dat_valid) begin
      rec_wr.dat_valid <= 1'b1;
    end else if (rec_wr.dat_ready) begin
      rec_wr.dat_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      rec_wr.dat_data  <= acc_words;
      rec_wr.dat_count <= acc_bytes;
      rec_wr.dat_last  <= acc_last;
    end else if (state == WbHdrData && !rec_wr.dat_valid) begin
      rec_wr.dat_data  <= header;
      rec_wr.dat_count <= BeatCountWidth'(SbHeaderBytes);
      rec_wr.dat_last  <= 1'b1;
    end
  end

  // CRC over the header words first, then every payload word four bytes behind
  assign crc_data = hdr_hashing ? ((hdr_word == 2'd2) ? '0 : header_words[hdr_word[0]]) :
      {sb.wb_data[CarryWidth-1:0], carry};

  wk_sb_crc u_crc (
      .state(crc_state),
      .data (crc_data),
      .next (crc_next)
  );

  // A last word of eight bytes (Ncb = 3K) leaves four in the carry, which take one
  // four-byte step before the header is written
  wk_sb_crc #(
      .DataWidth(CarryWidth)
  ) u_crc_tail (
      .state(crc_state),
      .data (carry),
      .next (crc_tail_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || state == WbIdle) begin
      crc_state <= '1;
      hdr_word <= '0;
      hdr_hashing <= 1'b0;
      carry <= '0;
      carry_full <= 1'b0;
    end else begin
      if (state == WbAddr && !hdr_hashing && hdr_word == '0) begin
        hdr_hashing <= 1'b1;
      end
      if (hdr_hashing) begin
        crc_state <= crc_next;
        hdr_word  <= hdr_word + 1'b1;
        if (hdr_word == 2'(HeaderWords - 1)) begin
          hdr_hashing <= 1'b0;
        end
      end else if (word_take) begin
        crc_state <= crc_next;
        carry <= sb.wb_data[WordWidth-1-:CarryWidth];
        carry_full <= (sb.wb_count == 4'(WordWidth / 8));
      end else if (words_done && carry_full) begin
        crc_state  <= crc_tail_next;
        carry_full <= 1'b0;
      end
    end
  end

  // Sequencing. WbDone takes an abort too, since the soft output may still wait there on held
  // responses after the walk and the record part. Only the cycle that gives done ignores it.
  assign done_now  = state == WbDone && released_sent && !sb.so_pending;
  assign abort_now = wb.abort && state != WbIdle && !done_now && !abort_seen;
  assign stopping  = abort_seen || abort_now;
  assign stop_req  = !stopping && state != WbIdle && (stop_seen || wb.stop);

  // A record error in the payload stops the payload write at once, and the header is never
  // written after one. An error of the soft output or the burst read, or a stop of the job,
  // cuts a payload that is still being read out, but one that was handed over whole
  // finishes and takes its header, so the stored record stays intact.
  assign rec_error_now = rec_wr.error && (state == WbPayload || state == WbPayloadWait);
  assign ro_failed = so_failed || rb_failed || (ro_accepted && (sb.so_error || sb.rb_error));
  assign halting = !stopping && ((state == WbPayload && (rec_error_now
      || (!payload_taken && (ro_failed || stop_req)))) || (state == WbPayloadWait && rec_error_now));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WbIdle;
      rec_wr.req_valid <= 1'b0;
      rec_wr.abort <= 1'b0;
      sb.ro_valid <= 1'b0;
      sb.ro_abort <= 1'b0;
      sb.ro_stop <= 1'b0;
      sb.so_abort <= 1'b0;
      rec_wr.stop <= 1'b0;
      wb.released <= 1'b0;
      wb.record_done <= 1'b0;
      wb.done <= 1'b0;
      wb.done_status <= StatusOk;
      wb.done_phase <= PhaseNone;
      wb.issued <= 1'b0;
      so_failed <= 1'b0;
      rb_failed <= 1'b0;
      ro_accepted <= 1'b0;
      ro_ended <= 1'b0;
      released_sent <= 1'b0;
      record_sent <= 1'b0;
      words_done <= 1'b0;
      payload_taken <= 1'b0;
      abort_seen <= 1'b0;
      stop_seen <= 1'b0;
      drain_wait <= 1'b0;
      status <= StatusOk;
    end else begin
      rec_wr.abort <= 1'b0;
      sb.ro_abort <= 1'b0;
      sb.so_abort <= 1'b0;
      wb.released <= 1'b0;
      wb.record_done <= 1'b0;
      wb.done <= 1'b0;

      // Errors of the read-out, kept until the job ends
      if (ro_accepted && sb.so_error) begin
        so_failed <= 1'b1;
      end
      if (ro_accepted && sb.rb_error) begin
        rb_failed <= 1'b1;
      end

      // Read-out handshake and its end. A read-out taken in the cycle of a stop has issued
      // nothing yet, so it is aborted.
      if (sb.ro_valid && sb.ro_ready) begin
        sb.ro_valid <= 1'b0;
        ro_accepted <= 1'b1;
        if (stopping || stop_req) begin
          sb.ro_abort <= 1'b1;
        end
      end else if (sb.ro_valid && (stopping || stop_req)) begin
        // Withdrawn rather than held, because a load may hold the unit for a whole walk
        sb.ro_valid <= 1'b0;
      end
      if (sb.ro_done) begin
        ro_ended <= 1'b1;
      end
      if ((sb.ro_done || ro_ended) && !released_sent) begin
        wb.released   <= 1'b1;
        released_sent <= 1'b1;
      end
      if (word_take && sb.wb_last) begin
        words_done <= 1'b1;
      end
      if (state == WbPayload && rec_wr.dat_valid && rec_wr.dat_ready && rec_wr.dat_last) begin
        payload_taken <= 1'b1;
      end

      // End of the record part. Every path out of the record writes passes WbDone once
      // their responses are in, while the soft output may still wait there. A read-out
      // without a record ends its record part at the start.
      if (!record_sent && (state == WbDone || (state == WbAddr && addr_valid && !job_record))) begin
        wb.record_done <= 1'b1;
        record_sent <= 1'b1;
      end

      // Request handshake. A stopped write-back aborts a request that was taken and
      // withdraws one that was not, which the client refuses while both IDs are retired.
      if (rec_wr.req_valid && rec_wr.req_ready) begin
        rec_wr.req_valid <= 1'b0;
        wb.issued <= 1'b1;
        if (stopping) begin
          rec_wr.abort <= 1'b1;
        end
      end else if (rec_wr.req_valid && (stopping || (stop_req && state == WbPayload))) begin
        rec_wr.req_valid <= 1'b0;
      end

      // A read-out held back by a refused request starts once the client takes it
      if (state == WbPayload && !stopping && !stop_req && !sb.ro_valid && !ro_accepted
          && rec_wr.req_valid && rec_wr.req_ready) begin
        sb.ro_valid <= 1'b1;
      end

      // A stop reaches the walk and the soft output once the read-out is taken, and a
      // read-out that never started has ended
      if (stop_req) begin
        stop_seen <= 1'b1;
        if (ro_accepted) begin
          sb.ro_stop <= 1'b1;
        end else if (!(sb.ro_valid && sb.ro_ready) && state != WbAddr) begin
          ro_ended <= 1'b1;
        end
      end

      case (state)
        WbIdle: begin
          wb.issued <= 1'b0;
          ro_accepted <= 1'b0;
          ro_ended <= 1'b0;
          released_sent <= 1'b0;
          record_sent <= 1'b0;
          words_done <= 1'b0;
          payload_taken <= 1'b0;
          abort_seen <= 1'b0;
          stop_seen <= 1'b0;
          drain_wait <= 1'b0;
          status <= StatusOk;
          so_failed <= 1'b0;
          rb_failed <= 1'b0;
          sb.ro_stop <= 1'b0;
          rec_wr.stop <= 1'b0;
          if (wb.start_valid) begin
            state <= WbAddr;
          end
        end
        WbAddr: begin
          if (addr_valid && stop_req) begin
            ro_ended <= 1'b1;
            state <= WbStop;
          end else if (addr_valid && !job_record) begin
            sb.ro_valid <= 1'b1;
            state <= WbSoft;
          end else if (addr_valid) begin
            rec_wr.req_valid <= 1'b1;
            sb.ro_valid <= rec_wr.req_ready;
            state <= WbPayload;
          end
        end
        WbPayload: begin
          if (halting) begin
            state <= WbStop;
          end else if (words_done && !acc_complete && !rec_wr.dat_valid && !carry_full) begin
            state <= WbPayloadWait;
          end
        end
        WbPayloadWait: begin
          if (halting) begin
            state <= WbStop;
          end else if (rec_wr.done) begin
            if (rec_wr.done_error) begin
              status <= StatusDmaWriteError;
              state  <= WbDone;
            end else begin
              rec_wr.req_valid <= 1'b1;
              state <= WbHdrReq;
            end
          end
        end
        WbHdrReq: begin
          if (rec_wr.req_ready) begin
            state <= WbHdrData;
          end
        end
        WbHdrData: begin
          if (rec_wr.dat_valid && rec_wr.dat_ready) begin
            state <= WbHdrWait;
          end
        end
        WbHdrWait: begin
          if (rec_wr.done) begin
            status <= rec_wr.done_error ? StatusDmaWriteError : StatusOk;
            state  <= WbDone;
          end
        end
        WbAbort: begin
          // We end once the client is idle. Writes left on a retired ID are reported on
          // wb.retired, and when wb.issued shows that we had a request taken, the scheduler
          // holds the process interlock until they are answered.
          drain_wait <= 1'b0;
          if (!ro_accepted && !sb.ro_valid) begin
            ro_ended <= 1'b1;
          end
          if (!drain_wait && !sb.ro_valid && !rec_wr.req_valid && (!ro_accepted || ro_ended)
              && !rec_wr.busy && !rec_wr.abort) begin
            state <= WbDone;
          end
        end
        WbStop: begin
          // The payload write ends once the bursts it issued have their responses
          if (!rec_wr.busy && !rec_wr.req_valid) begin
            rec_wr.stop <= 1'b0;
            state <= WbDone;
          end
        end
        WbSoft: begin
          if (ro_ended || sb.ro_done) begin
            state <= WbDone;
          end
        end
        WbDone: begin
          // Record error first, then the soft output, then the burst read
          if (done_now) begin
            wb.done <= 1'b1;
            if (status != StatusOk) begin
              wb.done_status <= status;
              wb.done_phase  <= PhaseRecordWrite;
            end else if (so_failed || sb.so_error) begin
              wb.done_status <= StatusDmaWriteError;
              wb.done_phase  <= PhaseSoftOutput;
            end else if (rb_failed) begin
              wb.done_status <= StatusDmaReadError;
              wb.done_phase  <= PhaseLlrRead;
            end else begin
              wb.done_status <= StatusOk;
              wb.done_phase  <= PhaseNone;
            end
            state <= WbIdle;
          end
        end
        default: state <= WbIdle;
      endcase

      // Stop of the payload write at the first error
      if (halting) begin
        if (rec_error_now) begin
          status <= StatusDmaWriteError;
          sb.ro_stop <= 1'b1;
        end
        if (rec_wr.busy || (rec_wr.req_valid && rec_wr.req_ready)) begin
          rec_wr.stop <= 1'b1;
        end
      end
      if (state == WbStop && (rec_wr.error || (rec_wr.done && rec_wr.done_error))) begin
        status <= StatusDmaWriteError;
      end

      // Abort: stop the read-out and the soft output, drop the open request and wait for
      // its responses
      if (abort_now) begin
        abort_seen <= 1'b1;
        drain_wait <= 1'b1;
        sb.so_abort <= 1'b1;
        rec_wr.stop <= 1'b0;
        state <= WbAbort;
        if (ro_accepted && !ro_ended && !sb.ro_done) begin
          sb.ro_abort <= 1'b1;
        end
        if (rec_wr.busy) begin
          rec_wr.abort <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == WbAddr && addr_valid) begin
      rec_wr.req_addr <= rec_addr + AddrWidth'(SbHeaderBytes);
      rec_wr.req_len <= XferLenWidth'(job_k) + XferLenWidth'({job_k, 1'b0})
          + ((job_code == CodeDoubleBinary) ? '0 : XferLenWidth'(NumTail));
    end else if (state == WbPayloadWait && rec_wr.done && !rec_wr.done_error) begin
      rec_wr.req_addr <= hdr_addr;
      rec_wr.req_len  <= XferLenWidth'(SbHeaderBytes);
    end
  end

  // Status towards the scheduler
  assign wb.busy = (state != WbIdle);
  assign rec_pending = (state == WbPayloadWait || state == WbHdrWait || state == WbStop
      || ((state == WbPayload || state == WbHdrData) && rec_wr.busy)) && rec_wr.axi_pending;
  assign rec_waiting = rec_pending || (rec_wr.req_valid && !rec_wr.req_ready && !rec_wr.busy);

  // A beat of any client of the read-out ends the wait, because the window counts the
  // cycles in which none of the job's transfers moves
  assign wb.waiting = (rec_waiting || sb.so_waiting || sb.rb_waiting)
      && !rec_wr.axi_beat && !sb.ro_beat;
  assign wb.waiting_phase = rec_waiting ? PhaseRecordWrite :
      sb.so_waiting ? PhaseSoftOutput : PhaseLlrRead;
  // Soft-output writes may be on AXI from the start of an export's read-out on
  assign wb.pending = sb.so_pending || (job_export && ro_accepted && state != WbIdle);
  assign wb.retired = rec_wr.abandoned;
endmodule

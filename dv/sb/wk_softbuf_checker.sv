// Soft-buffer manager invariants: record stream, read-out and write-back handshakes
module wk_softbuf_checker
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    wk_wb_if.unit wb,
    wk_sb_if.sb sb,
    wk_dma_rd_if.client rec_rd,
    wk_dma_wr_if.client rec_wr,
    input logic wb_idle,
    input logic rd_idle
);
  // Pulses
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wb.done |=> !wb.done);

  a_released_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wb.released |=> !wb.released);

  a_rd_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sb.rd_done |=> !sb.rd_done);

  a_hdr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sb.hdr_valid |=> !sb.hdr_valid);

  // Released comes once per write-back, never after its done
  logic released_seen;
  always_ff @(posedge clk) begin
    if (!rst_n || wb_idle) released_seen <= 1'b0;
    else if (wb.released) released_seen <= 1'b1;
  end

  a_released_once :
  assert property (@(posedge clk) disable iff (!rst_n) wb.released |-> !released_seen);

  a_released_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) wb.done |-> released_seen || wb.released);

  // The record part ends once per read-out and no later than done, with every record write
  // that was issued answered, since the scheduler releases the process interlock on it
  logic record_seen;
  always_ff @(posedge clk) begin
    if (!rst_n || wb_idle) record_seen <= 1'b0;
    else if (wb.record_done) record_seen <= 1'b1;
  end

  a_record_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wb.record_done |=> !wb.record_done);

  a_record_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb.record_done |-> !record_seen && (!wb_idle || wb.done));

  a_record_done_first :
  assert property (@(posedge clk) disable iff (!rst_n) wb.done |-> record_seen || wb.record_done);

  a_record_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb.record_done |-> !rec_wr.busy && !rec_wr.req_valid);

  // No record write is left to issue at the end of the record part. The header goes out
  // last, so a read-out that was not cut short ends its record part only once the header
  // write has its response. An abort or an error of the record write cuts the record part
  // early, and so do an error of the soft output or the burst read and a stop of the job
  // while the payload is still being handed over. Once its last beat is taken the payload
  // is finished and takes its header. After a cut the quiet client above is all we can ask.
  logic record_job;
  logic hdr_taken;
  logic hdr_answered;
  logic record_cut;
  logic payload_whole;

  always_ff @(posedge clk) begin
    if (!rst_n || wb_idle) begin
      hdr_taken <= 1'b0;
      hdr_answered <= 1'b0;
      record_cut <= 1'b0;
      payload_whole <= 1'b0;
    end else begin
      if (rec_wr.req_valid && rec_wr.req_ready && rec_wr.req_len == XferLenWidth'(SbHeaderBytes))
        hdr_taken <= 1'b1;
      if (hdr_taken && rec_wr.done) hdr_answered <= 1'b1;
      if (!hdr_taken && rec_wr.dat_valid && rec_wr.dat_ready && rec_wr.dat_last)
        payload_whole <= 1'b1;
      if (wb.abort || rec_wr.error || (rec_wr.done && rec_wr.done_error) ||
          (!payload_whole && (sb.so_error || sb.rb_error || wb.stop)))
        record_cut <= 1'b1;
    end
  end

  a_record_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb.record_done && record_job |-> hdr_answered || record_cut);

  // An aborted write-back reports done once the client is idle, and the scheduler sees
  // whether record writes are still left on a retired ID
  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) wb.done |-> !rec_wr.busy);

  a_retired_view :
  assert property (@(posedge clk) disable iff (!rst_n) wb.retired == rec_wr.abandoned);

  // At done, wb.issued tells whether the client took any request of this write-back
  logic taken_seen;
  always_ff @(posedge clk) begin
    if (!rst_n || (wb.start_valid && wb.start_ready)) taken_seen <= 1'b0;
    else if (rec_wr.req_valid && rec_wr.req_ready) taken_seen <= 1'b1;
  end

  a_issued_view :
  assert property (@(posedge clk) disable iff (!rst_n) wb.done |-> wb.issued == taken_seen);

  // Read-out request held until taken, and word stream held until taken. A read-out
  // request is withdrawn only by an abort or a stop of its write-back.
  logic wb_aborted;
  logic wb_stopped;
  always_ff @(posedge clk) begin
    if (!rst_n || wb_idle) begin
      wb_aborted <= 1'b0;
      wb_stopped <= 1'b0;
    end else begin
      if (wb.abort) wb_aborted <= 1'b1;
      if (wb.stop) wb_stopped <= 1'b1;
    end
  end

  a_ro_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb.ro_valid && !sb.ro_ready && !wb.abort && !wb_aborted && !wb.stop && !wb_stopped
      |=> sb.ro_valid && $stable(
      sb.ro_buf
  ));

  // A stopped read-out, unlike an aborted one, retires no AXI ID of its writes, so it ends
  // only once every write it issued has its response and the job's record never overtakes
  // them
  a_stop_no_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wb.stop || wb_stopped) && !wb.abort && !wb_aborted |-> !rec_wr.abort && !sb.so_abort);

  a_done_soft_answered :
  assert property (@(posedge clk) disable iff (!rst_n) wb.done |-> !sb.so_pending);

  // The scheduler stops or aborts a read-out only while it runs
  a_stop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wb.stop |=> !wb.stop);

  // A read-out that is aborted or stopped by an error may drop its word
  logic ro_stopping;
  logic ro_halt;
  assign ro_halt = sb.ro_abort || sb.ro_stop || sb.so_error || sb.rb_error;
  always_ff @(posedge clk) begin
    if (!rst_n || sb.ro_done) ro_stopping <= 1'b0;
    else if (ro_halt) ro_stopping <= 1'b1;
  end

  a_wb_word_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb.wb_valid && !sb.wb_ready && !ro_halt && !ro_stopping |=> sb.wb_valid);

  a_wb_word_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb.wb_valid |-> sb.wb_count != '0 && sb.wb_count <= 4'd8);

  a_wb_word_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb.wb_valid && !sb.wb_last |-> sb.wb_count == 4'd8);

  // The last word holds the four bytes left over from Ncb = 3K+12, or eight for Ncb = 3K
  a_wb_last_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb.wb_valid && sb.wb_last |->
      sb.wb_count == ((sb.ro_code == CodeDoubleBinary) ? 4'd8 : 4'd4));

  // Stop rule of the record write: no beat on offer while stopped, and a stop only on a
  // request that the client runs
  a_wr_no_beat_at_stop :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wr.stop |-> !rec_wr.dat_valid);

  a_wr_stop_in_request :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wr.stop |-> rec_wr.busy || rec_wr.done);

  // A read-out without record issues no record write, so the process interlock never
  // holds for it
  always_ff @(posedge clk) begin
    if (!rst_n) record_job <= 1'b0;
    else if (wb.start_valid && wb.start_ready) record_job <= wb.record;
  end

  a_export_only_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !wb_idle && !record_job |-> !rec_wr.req_valid && !wb.issued);

  // Status and phase agree, and the soft output is over at done
  a_done_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb.done |-> (wb.done_status == StatusOk) == (wb.done_phase == PhaseNone));

  a_done_soft_over :
  assert property (@(posedge clk) disable iff (!rst_n) wb.done |-> !wb.pending);

  // Soft-output writes count as pending from the start of an export's read-out on
  logic export_job;
  logic ro_taken;
  always_ff @(posedge clk) begin
    if (!rst_n || wb_idle) begin
      ro_taken <= 1'b0;
    end else if (sb.ro_valid && sb.ro_ready) begin
      ro_taken <= 1'b1;
    end
    if (!rst_n) export_job <= 1'b0;
    else if (wb.start_valid && wb.start_ready) export_job <= wb.job.export_soft;
  end

  a_pending_view :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb.pending == (sb.so_pending || (export_job && ro_taken && !wb_idle)));

  // The first abort of a read-out reaches a soft output that is still pending, in every state
  a_abort_soft :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb.abort && !wb_idle && wb.pending && !wb_aborted |=> sb.so_abort);

  a_waiting_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb.waiting |-> wb.waiting_phase inside {PhaseRecordWrite, PhaseSoftOutput, PhaseLlrRead});

  // Record beats reach rate recovery only after an accepted header
  logic hdr_accepted;
  always_ff @(posedge clk) begin
    if (!rst_n || rd_idle) hdr_accepted <= 1'b0;
    else if (sb.hdr_valid && sb.hdr_ok) hdr_accepted <= 1'b1;
  end

  a_beat_after_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb.rd_valid |-> hdr_accepted || (sb.hdr_valid && sb.hdr_ok));

  a_no_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rd_idle |-> !rec_rd.req_valid);

  // Write beats only while a record write request runs
  a_wr_beat_in_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_wr.dat_valid && rec_wr.dat_ready |-> rec_wr.busy);

  // A record write is offered only to an idle client, so a refusal means both AXI IDs are
  // retired, and the write-back's window counts it
  a_wr_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wr.req_valid |-> !rec_wr.busy);

  a_wr_refused_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_wr.req_valid && !rec_wr.req_ready |-> wb.waiting);

  // A record write request stays on offer until taken, unless its write-back is aborted or
  // stopped
  a_wr_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_wr.req_valid && !rec_wr.req_ready && !wb.abort && !wb_aborted && !wb.stop &&
      !wb_stopped |=> rec_wr.req_valid);

  a_wr_withdraw_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_wr.req_valid && !rec_wr.req_ready ##1 !rec_wr.req_valid |-> wb_aborted || wb_stopped);

  // The read-out starts only once the client can take the record write
  a_ro_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb.ro_valid |-> rec_wr.req_ready || !rec_wr.req_valid);

  // The record read is offered only to an idle client, so a refusal means both AXI IDs are
  // retired, and rate recovery counts it
  a_rd_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rec_rd.req_valid |-> !rec_rd.busy);

  a_rd_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb.rd_refused == (rec_rd.req_valid && !rec_rd.req_ready));

  // A record read request stays on offer until taken, unless rate recovery aborts it
  a_rd_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_rd.req_valid && !rec_rd.req_ready && !sb.rd_abort |=> rec_rd.req_valid);

  a_rd_withdraw_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_rd.req_valid && !rec_rd.req_ready ##1 !rec_rd.req_valid |-> $past(
      sb.rd_abort
  ));
endmodule

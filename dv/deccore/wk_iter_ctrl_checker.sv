// Assertions of wk_iter_ctrl, bound into every instance
module wk_iter_ctrl_checker
  import wk_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n,

    // Scheduler side
    input logic                      start_valid,
    input logic                      start_ready,
    input logic  [              4:0] start_max_iter,
    input code_e                     start_code,
    input logic                      start_log_map,
    input logic                      start_entry_cf,
    input logic                      released,
    input logic                      result_valid,
    input logic                      result_ready,
    input logic  [     CtxWidth-1:0] result_ctx,
    input logic  [              7:0] result_status,
    input logic  [HalfIterWidth-1:0] result_half_iters,
    input logic  [             23:0] result_crc_rem,
    input logic                      abort_valid,
    input logic                      abort_done,

    // Decoder core
    input logic  sctl_job_start,
    input logic  sctl_hi_start,
    input logic  sctl_hi_done,
    input logic  sctl_abort,
    input logic  sctl_busy,
    input logic  mctl_prepare,
    input logic  mctl_hi_start,
    input logic  mctl_pl_valid,
    input logic  mctl_pl_data_valid,
    input code_e sctl_code,
    input code_e mctl_code,
    input logic  sctl_log_map,
    input logic  mctl_serialize,
    input logic  mctl_conflict,

    // Output stream
    input logic                      req_valid,
    input logic                      req_ready,
    input logic [     AddrWidth-1:0] req_addr,
    input logic [  XferLenWidth-1:0] req_len,
    input logic                      dat_valid,
    input logic                      dat_ready,
    input logic [  AxiDataWidth-1:0] dat_data,
    input logic [BeatCountWidth-1:0] dat_count,
    input logic                      dat_last,
    input logic                      dma_abort,

    // Internals
    input logic                     abort_pending,
    input logic                     decide,
    input logic                     in_run,
    input logic [             11:0] write_count,
    input logic [             11:0] seg_pairs,
    input logic                     weights_ready,
    input logic                     launch,
    input logic [HalfIterWidth-1:0] launch_half,
    input logic                     pass_start,
    input logic [HalfIterWidth-1:0] half,
    input logic [HalfIterWidth-1:0] last_half,
    input logic                     running,
    input logic                     fill_block,
    input logic                     issue
);
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The first edge has no past sample to judge by
  logic past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  // Nothing is driven while reset is low
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) past_valid && !rst_n && $past(
      !rst_n
  ) |-> !start_ready && !released && !result_valid && !abort_done && !sctl_job_start &&
      !sctl_hi_start && !sctl_abort && !mctl_pl_valid && !req_valid && !dat_valid && !dma_abort);

  // Scheduler contract
  a_start_hold :
  assume property (start_valid && !start_ready |=> start_valid);
  a_limit_range :
  assume property (start_valid && start_ready |-> (start_max_iter >= 5'd1)
      && (start_max_iter <= 5'(MaxIterations)));
  a_abort_one :
  assume property (abort_valid |-> !abort_pending);
  a_db_entry_cf :
  assume property (start_valid && start_ready && (start_code == CodeDoubleBinary)
      |-> start_entry_cf);

  // Pulses
  a_released_pulse :
  assert property (released |=> !released);
  a_abort_done_pulse :
  assert property (abort_done |=> !abort_done);
  a_hi_start_pulse :
  assert property (sctl_hi_start |=> !sctl_hi_start);
  a_job_start_pulse :
  assert property (sctl_job_start |=> !sctl_job_start);
  a_hi_start_both :
  assert property (sctl_hi_start == mctl_hi_start);

  // Every half-iteration is prepared early enough for its first read route
  localparam int PrepareLead = 3;

  logic prepare_seen;
  logic [2:0] prepare_lead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prepare_seen <= 1'b0;
      prepare_lead <= '0;
    end else if (mctl_prepare) begin
      prepare_seen <= 1'b1;
      prepare_lead <= 3'd1;
    end else begin
      if (mctl_hi_start) begin
        prepare_seen <= 1'b0;
      end
      if (prepare_lead != '1) begin
        prepare_lead <= prepare_lead + 1'b1;
      end
    end
  end

  a_prepare_ahead :
  assert property (mctl_hi_start |-> prepare_seen && (prepare_lead >= 3'(PrepareLead)))
  else $error("hi_start %0d cycles after prepare", prepare_lead);

  // Result offer holds until taken, unless its job is aborted
  a_result_hold :
  assert property (result_valid && !result_ready |=> (result_valid && $stable(
      result_ctx
  ) && $stable(
      result_status
  ) && $stable(
      result_half_iters
  ) && $stable(
      result_crc_rem
  )) || abort_pending);

  // Output request and data stream. A request may be withdrawn when its job is
  // stopped, which the drain's own checker asserts
  a_req_hold :
  assert property (req_valid && !req_ready ##1 req_valid |-> $stable(req_addr) && $stable(req_len));
  a_dat_hold :
  assert property (dat_valid && !dat_ready |=> (dat_valid && $stable(
      dat_data
  ) && $stable(
      dat_count
  ) && $stable(
      dat_last
  )) || dma_abort);
  a_dat_full :
  assert property (dat_valid |-> (dat_count != '0) && (dat_count <= 6'(BeatBytes))
      && (dat_last || (dat_count == 6'(BeatBytes))));
  a_dat_after_req :
  assert property (dat_valid |-> !req_valid);

  // Half-iterations
  a_writes_per_half :
  assert property (decide |-> write_count == seg_pairs);
  a_weights_in_time :
  assert property ((launch && (launch_half != '0)) || pass_start |-> weights_ready);
  a_limit_kept :
  assert property (running |-> half <= last_half)
  else $error("half %0d beyond the last %0d", half, last_half);
  a_plane_idle_siso :
  assert property (mctl_pl_valid |-> !sctl_busy);
  a_plane_latency :
  assert property (mctl_pl_valid |-> ##2 mctl_pl_data_valid);
  a_fill_free :
  assert property (issue |-> !fill_block);

  // Both sides run the job's code, and a double-binary job is never serialized
  a_code_both :
  assert property (sctl_hi_start |-> sctl_code == mctl_code);
  a_code_held :
  assert property ($past(rst_n) && running && $past(running) |-> $stable(mctl_code));
  a_db_no_serial :
  assert property (mctl_hi_start && (mctl_code == CodeDoubleBinary) |-> !mctl_serialize);
  a_db_no_conflict :
  assert property (running && (mctl_code == CodeDoubleBinary) |-> !mctl_conflict);

  // The SISO array gets the accepted job's mode with its code, and keeps it for the job
  a_log_map_job :
  assert property (start_valid && start_ready |=> sctl_log_map == $past(start_log_map));
  a_log_map_held :
  assert property ($past(rst_n) && running && $past(running) |-> $stable(sctl_log_map));

  // The last write is counted only after hi_done, so no stop check is decided while running
  a_no_stop_in_run :
  assert property (in_run |-> write_count != seg_pairs);

  // Liveness: an accepted job reaches the output pass or an abort
  a_hi_done_follows :
  assert property (sctl_hi_start |-> ##[1:20000] (sctl_hi_done || sctl_abort));
endmodule

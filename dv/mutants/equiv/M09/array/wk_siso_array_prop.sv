// SISO array: the checker's a_bound_setup, a_alpha_hold and a_alpha_stored for every input
// sequence whose half-iteration set-ups follow wk_siso_ctl_order
module wk_siso_array_prop
  import wk_pkg::*;
  import wk_siso_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n,

    // Iteration control
    input logic job_start,
    input logic hi_start,
    input logic hi_interleaved,
    input code_e code,
    input logic log_map,
    input logic export_soft,
    input logic [3:0] hi_iter,
    input logic [SegLenWidth-1:0] seg_len,
    input logic abort,

    // Memories
    input logic stall,
    input logic rd_data_valid,
    input logic [NumSiso-1:0][1:0][LlrWidth-1:0] rd_sys,
    input logic [NumSiso-1:0][1:0][LlrWidth-1:0] rd_par,
    input logic [NumSiso-1:0][1:0][ExtWidth-1:0] rd_apr,
    input logic [NumSiso-1:0][ExtWidth-1:0] rd_apr11,
    input logic [NumSiso-1:0][1:0] rd_oth,
    input logic [NumTail-1:0][LlrWidth-1:0] tail_llr
);
  localparam int PairWidth = $clog2(KMax / NumSiso / 2);
  localparam int SlotWidth = $clog2((2 ** PairWidth) + DbFwdOffset + FwdDelay + 4);
  localparam int WindowWidth = PairWidth - PairOffsetWidth;
  localparam int WriteStage = FwdAcsStage + 1;

  wk_siso_ctl_if ctl ();
  wk_siso_mem_if #(.NumSiso(NumSiso)) smem ();

  assign ctl.job_start = job_start;
  assign ctl.hi_start = hi_start;
  assign ctl.hi_interleaved = hi_interleaved;
  assign ctl.code = code;
  assign ctl.log_map = log_map;
  assign ctl.export_soft = export_soft;
  assign ctl.hi_iter = hi_iter;
  assign ctl.seg_len = seg_len;
  assign ctl.abort = abort;
  assign smem.stall = stall;
  assign smem.rd_data_valid = rd_data_valid;
  assign smem.rd_sys = rd_sys;
  assign smem.rd_par = rd_par;
  assign smem.rd_apr = rd_apr;
  assign smem.rd_apr11 = rd_apr11;
  assign smem.rd_oth = rd_oth;
  assign smem.tail_llr = tail_llr;

  wk_siso_array #(
      .NumSiso(NumSiso)
  ) u_array (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.siso),
      .smem (smem.siso)
  );

  // Set-up order, proved of the iteration control by the part iter_order
  logic last_valid_q;
  logic [3:0] last_iter_q;
  logic last_interleaved_q;
  logic done_q;
  logic ok;

  wk_siso_ctl_order u_order (
      .clk               (clk),
      .rst_n             (rst_n),
      .hi_start          (hi_start),
      .hi_iter           (hi_iter),
      .hi_interleaved    (hi_interleaved),
      .hi_done           (ctl.hi_done),
      .abort             (abort),
      .last_valid_q      (last_valid_q),
      .last_iter_q       (last_iter_q),
      .last_interleaved_q(last_interleaved_q),
      .done_q            (done_q),
      .ok                (ok)
  );

  // The proof starts in reset. That is sound because the registers it relies on have no
  // defined value before the block's first reset (Interface specification, Ports).
  logic init = 1'b1;
  logic past_rst_n;

  always_ff @(posedge clk) begin
    init <= 1'b0;
    past_rst_n <= rst_n;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end
    // Sound because wk_fec joins the array and the iteration control by these signals alone,
    // and the part iter_order proves ok of the iteration control in every cycle after the
    // first, for any hi_done.
    if (!init) begin
      assume (ok);
    end
  end

  // Segment-end alpha tracking, as in the SISO array checker
  logic bound_code;
  logic bound_bank;
  logic bound_first_iter;
  logic alpha_wr;
  metric_vec_t [NumSiso-1:0] alpha_end;
  logic setup_q;
  logic start_seen_q;
  logic alpha_hold_q;
  logic alpha_hold;
  logic alpha_hold_next;
  logic [1:0][1:0] alpha_stored_q;

  assign bound_code = u_array.code_q;
  assign bound_bank = u_array.bank_q;
  assign bound_first_iter = u_array.first_iter_q;
  assign alpha_wr = u_array.alpha_wr;
  assign alpha_end = u_array.alpha_end;
  assign alpha_hold = alpha_hold_q && !setup_q;
  assign alpha_hold_next = alpha_hold || (alpha_wr && !stall);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
      start_seen_q <= 1'b0;
      alpha_hold_q <= 1'b0;
      alpha_stored_q <= '0;
    end else begin
      setup_q <= hi_start;
      if (hi_start) begin
        start_seen_q <= 1'b1;
      end
      alpha_hold_q <= alpha_hold_next;
      alpha_stored_q[bound_code][bound_bank] <= alpha_hold_next;
    end
  end

  // Previous cycle of the checker's $stable
  logic hi_start_q;
  logic [2:0] bound_q;
  metric_vec_t [NumSiso-1:0] alpha_end_q;

  always_ff @(posedge clk) begin
    hi_start_q <= hi_start;
    bound_q <= {bound_code, bound_bank, bound_first_iter};
    alpha_end_q <= alpha_end;
  end

  always_comb begin
    if (!init && past_rst_n && rst_n && !hi_start_q) begin
      a_bound_setup : assert ({bound_code, bound_bank, bound_first_iter} == bound_q);
    end
    if (!init && rst_n && alpha_hold) begin
      a_alpha_hold : assert (alpha_end == alpha_end_q);
    end
    if (rst_n && start_seen_q && !bound_first_iter) begin
      a_alpha_stored : assert (alpha_stored_q[bound_code][!bound_bank]);
    end
  end

  // Invariants of the induction. The set-up in the array matches the last one given, the
  // half-iteration before it stored its alphas, and so did the one before that of the same
  // code. A finished or dropped half-iteration leaves the array idle.
  logic outstanding;
  logic idle;
  logic pred_code;
  logic pred_bank;

  assign outstanding = last_valid_q && !done_q;
  assign idle = !u_array.start_pending_q && !u_array.run_q && !u_array.hi_done_q;
  assign pred_code = !last_interleaved_q;
  assign pred_bank = last_interleaved_q ? last_iter_q[0] : !last_iter_q[0];

  always_comb begin
    if (rst_n) begin
      if (last_valid_q) begin
        assert (bound_code == last_interleaved_q && bound_bank == last_iter_q[0]
            && bound_first_iter == (last_iter_q == '0));
        assert (start_seen_q);
        if (last_iter_q != '0 || last_interleaved_q) begin
          assert (alpha_stored_q[pred_code][pred_bank]);
        end
        if (last_iter_q != '0) begin
          assert (alpha_stored_q[last_interleaved_q][!last_iter_q[0]]);
        end
      end
      if (!outstanding) begin
        assert (idle);
      end
      if (last_valid_q && done_q) begin
        assert (alpha_hold_q && !setup_q && alpha_stored_q[last_interleaved_q][last_iter_q[0]]);
      end
      if (setup_q) begin
        assert (!u_array.run_q && !u_array.hi_done_q);
      end
    end
  end

  // Forward tags. A tag that ends the half-iteration is the only one of its run that can
  // be found at its stage or behind it, and the slot counter runs ahead of it by its stage.
  logic [SlotWidth:0] last_slot;
  logic [FwdDelay:0] tag_valid;
  logic [FwdDelay:0] tag_last;
  logic stored_run;

  assign last_slot = (SlotWidth + 1)'(u_array.fwd_start)
      + (u_array.db_q ? (SlotWidth + 1)'({u_array.last_window_q, u_array.last_offset_q})
                      : (SlotWidth + 1)'({u_array.last_window_q, u_array.last_offset_q[3:0]}));

  for (genvar stage = 0; stage <= FwdDelay; stage++) begin : g_stage
    assign tag_valid[stage] = u_array.fwd_q[stage].valid;
    assign tag_last[stage] = u_array.fwd_q[stage].valid && u_array.fwd_q[stage].last;
  end

  assign stored_run = |tag_last[FwdDelay:WriteStage+1];

  always_comb begin
    if (rst_n) begin
      if (u_array.start_pending_q || u_array.run_q) begin
        assert (u_array.db_q || u_array.last_offset_q < OffsetWidth'(SubWindowPairs));
        assert (!u_array.db_q || u_array.last_window_q < WindowWidth'(2 ** (PairWidth - OffsetWidth)));
      end
      assert (!(u_array.start_pending_q && u_array.run_q));
      if (!u_array.run_q) begin
        assert (tag_valid == '0);
      end
      for (int stage = 0; stage <= FwdDelay; stage++) begin
        if (tag_last[stage]) begin
          assert (u_array.run_q
              && (SlotWidth + 1)'(u_array.slot_q) == last_slot + (SlotWidth + 1)'(stage + 1));
          for (int behind = 0; behind < stage; behind++) begin
            assert (!tag_valid[behind]);
          end
        end
      end
      if (outstanding) begin
        if (alpha_hold) begin
          assert ((u_array.run_q && stored_run) || (!u_array.run_q && u_array.hi_done_q
              && !u_array.start_pending_q));
        end else begin
          assert (!u_array.hi_done_q && !stored_run);
        end
      end
    end
  end

  // The same three properties in the form in which wk_siso_bound_miter assumes them. Its
  // time zero is the first cycle after the first reset, where every entry counts as stored.
  // It has no reset of its own, and its set-up mark is the cycle after hi_start.
  logic started_q = 1'b0;
  logic miter_setup;
  logic miter_hold_q;
  logic miter_hold;
  logic miter_hold_next;
  logic [1:0][1:0] miter_stored_q;

  assign miter_setup = hi_start_q;
  assign miter_hold = miter_hold_q && !miter_setup;
  assign miter_hold_next = miter_hold || (alpha_wr && !stall);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      started_q <= 1'b1;
    end
    if (!started_q && !rst_n) begin
      miter_hold_q <= 1'b0;
      miter_stored_q <= '1;
    end else begin
      miter_hold_q <= miter_hold_next;
      miter_stored_q[bound_code][bound_bank] <= miter_hold_next;
    end
  end

  always_comb begin
    if (started_q && !miter_setup) begin
      m_bound_setup : assert ({bound_code, bound_bank, bound_first_iter} == bound_q);
    end
    if (started_q && miter_hold) begin
      m_alpha_hold : assert (alpha_end == alpha_end_q);
    end
    if ((started_q || rst_n) && !bound_first_iter) begin
      m_alpha_stored : assert (miter_stored_q[bound_code][!bound_bank]);
    end

    // The miter's tracking covers the checker's, which a reset clears
    if (started_q) begin
      if (alpha_hold_q) begin
        assert (miter_hold_q && setup_q == hi_start_q);
      end
      for (int c = 0; c < 2; c++) begin
        for (int b = 0; b < 2; b++) begin
          if (alpha_stored_q[c][b]) begin
            assert (miter_stored_q[c][b]);
          end
        end
      end
      if (miter_hold && !alpha_hold) begin
        assert (!u_array.run_q && !u_array.start_pending_q && tag_valid == '0);
      end
    end
  end

  // A half-iteration runs to its hi_done after storing its alphas. A later iteration's
  // set-up takes about 80 cycles, more than the cover search finishes in reasonable time.
  always_comb begin
    if (rst_n) begin
      cover (last_valid_q && done_q && alpha_stored_q[bound_code][bound_bank]);
    end
  end
endmodule

// Array of NumSiso radix-4 decoders running in lockstep, max-log-MAP or log-MAP by job.
// One slot counter sequences a half-iteration: read slot k of sub-window
// w = k/S fetches a step pair or couple in descending order for the backward
// pass, and the forward pass of the same sub-window reads the reversal buffers
// S + BwdDelay slots later, so that it overlaps the next backward pass. The
// sub-window length S is 16 pairs for the binary code and 32 couples for the
// double-binary code. Every register of the array advances only in cycles
// without smem.stall.
//
// Slot order and timing. Cycles below count only cycles without smem.stall. With
// P = L/2 pairs or couples per window, sub-window w holds n(w) = min(S, P - w*S).
//
//   read slot s     for s = 0 to P-1, sub-window w = floor(s/S) reads pair or
//                   couple w*S + n(w) - 1 - (s mod S) of every window
//   read request    rd_valid and rd_pair of slot s in cycle hi_start + 3 + s,
//                   one per cycle with no gap
//   write           wr_valid and wr_pair of pair or couple c in cycle
//                   hi_start + 3 + c + S + BwdDelay + FwdDelay, ascending with
//                   no gap, which is hi_start + 52 + c for a couple and
//                   hi_start + 36 + c for a binary pair
//   hi_done         the cycle after the last write, hi_start + P + 52 for the
//                   double-binary code and hi_start + P + 36 for the binary code
//
// A job with export_soft set writes the soft-output exports of every pair or couple
// with its extrinsic write, in the same cycle and at the same pair, and marks those of
// an interleaved half-iteration as parity 2.
//
// For example the double-binary code at K=576 with eight decoders has P = 36 and
// reads couples 31, 30, ..., 0, 35, 34, 33, 32 in slots 0 to 35. The counts above
// assume ctl.busy low at hi_start. The first request waits for the tail metrics of
// a binary job and for the end of the previous half-iteration. Both modes take the
// same cycles, and the mode is taken with the code of the job at job_start.
module wk_siso_array
  import wk_pkg::*;
  import wk_siso_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n,
    wk_siso_ctl_if.siso ctl,
    wk_siso_mem_if.siso smem
);
  localparam int PairWidth = $clog2(KMax / NumSiso / 2);
  localparam int WindowWidth = PairWidth - PairOffsetWidth;
  localparam int SlotWidth = $clog2((2 ** PairWidth) + DbFwdOffset + FwdDelay + 4);
  localparam int SlotWindowWidth = SlotWidth - PairOffsetWidth;
  localparam logic [SlotWidth-1:0] FwdSlot = SlotWidth'(FwdOffset);
  localparam logic [SlotWidth-1:0] DbFwdSlot = SlotWidth'(DbFwdOffset);
  localparam logic [OffsetWidth-1:0] FullIndexMax = OffsetWidth'(SubWindowPairs - 1);
  localparam logic [OffsetWidth-1:0] DbFullIndexMax = OffsetWidth'(DbSubWindowSlots - 1);

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic last_window;
    logic [WindowWidth-1:0] window;
    logic [OffsetWidth-1:0] offset;
    logic [PairWidth-1:0] pair;
  } bwd_tag_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [WindowWidth-1:0] window;
    logic [OffsetWidth-1:0] offset;
    logic [PairWidth-1:0] pair;
  } fwd_tag_t;

  // The double-binary mode relies on the relabelling of the code definition
  if (DbOrder < 0) begin : g_relabel
    $error("no state relabelling of the double-binary trellis keeps the radix-4 wiring");
  end

  logic adv;
  logic tail_busy;
  metric_vec_t [NumCodes-1:0] tail_beta;

  // Stall fans out to every register enable here. We keep it unregistered, because a local
  // copy would see it a cycle after the memories and the address generator do.
  assign adv = !smem.stall;

  // Mode and export of the job
  logic log_map_q;
  logic export_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_map_q <= 1'b0;
      export_q  <= 1'b0;
    end else if (ctl.job_start) begin
      log_map_q <= ctl.log_map;
      export_q  <= ctl.export_soft;
    end
  end

  // Half-iteration set-up
  logic start_pending_q;
  logic run_q;
  logic db_q;
  logic code_q;
  logic bank_q;
  logic first_iter_q;
  logic [WindowWidth-1:0] last_window_q;
  logic [OffsetWidth-1:0] last_offset_q;
  logic [SlotWidth-1:0] slot_q;
  logic hi_done_q;
  logic [PairWidth-1:0] pairs_m1;
  logic run_start;
  logic run_end;

  assign pairs_m1 = PairWidth'(ctl.seg_len >> 1) - 1'b1;

  always_ff @(posedge clk) begin
    if (ctl.hi_start) begin
      db_q <= (ctl.code == CodeDoubleBinary);
      code_q <= ctl.hi_interleaved;
      bank_q <= ctl.hi_iter[0];
      first_iter_q <= (ctl.hi_iter == '0);
      if (ctl.code == CodeDoubleBinary) begin
        last_window_q <= WindowWidth'(pairs_m1[PairWidth-1:OffsetWidth]);
        last_offset_q <= pairs_m1[OffsetWidth-1:0];
      end else begin
        last_window_q <= pairs_m1[PairWidth-1:PairOffsetWidth];
        last_offset_q <= OffsetWidth'(pairs_m1[PairOffsetWidth-1:0]);
      end
    end
  end

  assign run_start = adv && start_pending_q && !run_q && !tail_busy;

  // Run control
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.abort) begin
      start_pending_q <= 1'b0;
      run_q <= 1'b0;
      slot_q <= '0;
      hi_done_q <= 1'b0;
    end else begin
      if (ctl.hi_start) begin
        start_pending_q <= 1'b1;
      end else if (run_start) begin
        start_pending_q <= 1'b0;
      end

      if (run_start) begin
        run_q  <= 1'b1;
        slot_q <= '0;
      end else if (adv && run_end) begin
        run_q <= 1'b0;
      end else if (adv && run_q) begin
        slot_q <= slot_q + 1'b1;
      end

      hi_done_q <= adv && run_end;
    end
  end

  assign ctl.hi_done = hi_done_q;
  assign ctl.busy = start_pending_q || run_q || tail_busy;

  // Sub-window and index of a slot
  function automatic logic [SlotWindowWidth-1:0] slot_window(logic double_binary,
                                                             logic [SlotWidth-1:0] slot);
    return double_binary ? SlotWindowWidth'(slot >> OffsetWidth) :
        slot[SlotWidth-1:PairOffsetWidth];
  endfunction

  function automatic logic [OffsetWidth-1:0] slot_index(logic double_binary,
                                                        logic [OffsetWidth-1:0] slot);
    return double_binary ? slot : OffsetWidth'(slot[PairOffsetWidth-1:0]);
  endfunction

  // Pair or couple number in the segment
  function automatic logic [PairWidth-1:0] window_pair(
      logic double_binary, logic [WindowWidth-1:0] window, logic [OffsetWidth-1:0] offset);
    return double_binary ? {window[PairWidth-OffsetWidth-1:0], offset} :
        {window, offset[PairOffsetWidth-1:0]};
  endfunction

  logic [OffsetWidth-1:0] full_index_max;

  assign full_index_max = db_q ? DbFullIndexMax : FullIndexMax;

  // Read slot: sub-windows ascending, pairs or couples descending
  logic [SlotWindowWidth-1:0] rd_window;
  logic [OffsetWidth-1:0] rd_index;
  logic rd_last_window;
  logic [OffsetWidth-1:0] rd_index_max;
  bwd_tag_t rd_tag;

  assign rd_window = slot_window(db_q, slot_q);
  assign rd_index = slot_index(db_q, slot_q[OffsetWidth-1:0]);
  assign rd_last_window = (rd_window == SlotWindowWidth'(last_window_q));
  assign rd_index_max = rd_last_window ? last_offset_q : full_index_max;

  always_comb begin
    rd_tag.valid = run_q && (rd_window <= SlotWindowWidth'(last_window_q))
        && (rd_index <= rd_index_max);
    rd_tag.first = (rd_index == '0);
    rd_tag.last = (rd_index == rd_index_max);
    rd_tag.last_window = rd_last_window;
    rd_tag.window = rd_window[WindowWidth-1:0];
    rd_tag.offset = rd_index_max - rd_index;
    rd_tag.pair = window_pair(db_q, rd_window[WindowWidth-1:0], rd_index_max - rd_index);
  end

  // Forward slot: the same sub-window S + BwdDelay slots later, ascending
  logic [SlotWidth-1:0] fwd_start;
  logic [SlotWidth-1:0] fwd_slot;
  logic [SlotWindowWidth-1:0] fwd_window;
  logic [OffsetWidth-1:0] fwd_index;
  logic fwd_last_window;
  logic [OffsetWidth-1:0] fwd_index_max;
  fwd_tag_t fwd_tag;

  assign fwd_start = db_q ? DbFwdSlot : FwdSlot;
  assign fwd_slot = slot_q - fwd_start;
  assign fwd_window = slot_window(db_q, fwd_slot);
  assign fwd_index = slot_index(db_q, fwd_slot[OffsetWidth-1:0]);
  assign fwd_last_window = (fwd_window == SlotWindowWidth'(last_window_q));
  assign fwd_index_max = fwd_last_window ? last_offset_q : full_index_max;

  always_comb begin
    fwd_tag.valid = run_q && (slot_q >= fwd_start)
        && (fwd_window <= SlotWindowWidth'(last_window_q)) && (fwd_index <= fwd_index_max);
    fwd_tag.first = (fwd_window == '0) && (fwd_index == '0);
    fwd_tag.last = fwd_last_window && (fwd_index == fwd_index_max);
    fwd_tag.window = fwd_window[WindowWidth-1:0];
    fwd_tag.offset = fwd_index;
    fwd_tag.pair = window_pair(db_q, fwd_window[WindowWidth-1:0], fwd_index);
  end

  // Tag pipelines
  bwd_tag_t [BwdDelay:0] bwd_q;
  fwd_tag_t [FwdDelay:0] fwd_q;
  logic beta_store_q;
  logic [WindowWidth-1:0] beta_store_window_q;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.abort) begin
      bwd_q <= '0;
      fwd_q <= '0;
      beta_store_q <= 1'b0;
      beta_store_window_q <= '0;
    end else if (adv) begin
      bwd_q[0] <= rd_tag;
      for (int stage = 1; stage <= BwdDelay; stage++) begin
        bwd_q[stage] <= bwd_q[stage-1];
      end
      fwd_q[0] <= fwd_tag;
      for (int stage = 1; stage <= FwdDelay; stage++) begin
        fwd_q[stage] <= fwd_q[stage-1];
      end
      beta_store_q <= bwd_q[BwdDelay].valid && bwd_q[BwdDelay].last;
      beta_store_window_q <= bwd_q[BwdDelay].window;
    end
  end

  assign run_end = fwd_q[FwdDelay].valid && fwd_q[FwdDelay].last;

  // Memory side
  assign smem.rd_valid = bwd_q[0].valid;
  assign smem.rd_pair = bwd_q[0].pair;
  assign smem.wr_valid = fwd_q[FwdDelay].valid;
  assign smem.wr_pair = fwd_q[FwdDelay].pair;
  assign smem.exp_valid = fwd_q[FwdDelay].valid && export_q;
  assign smem.exp_parity2 = code_q;
  assign smem.exp_pair = fwd_q[FwdDelay].pair;

  // Tail metrics, binary jobs only
  logic tail_start;

  assign tail_start = ctl.job_start && (ctl.code == CodeBinary);

  wk_siso_tail u_tail (
      .clk      (clk),
      .rst_n    (rst_n),
      .adv      (adv),
      .start    (tail_start),
      .log_map  (ctl.log_map),
      .abort    (ctl.abort),
      .tail_llr (smem.tail_llr),
      .busy     (tail_busy),
      .tail_beta(tail_beta)
  );

  // Boundary metrics
  logic beta_rd;
  logic [WindowWidth-1:0] beta_rd_window;
  logic beta_take;
  logic alpha_wr;
  metric_vec_t [NumSiso-1:0] beta_start;
  metric_vec_t [NumSiso-1:0] beta_end;
  metric_vec_t [NumSiso-1:0] alpha_start;
  metric_vec_t [NumSiso-1:0] alpha_end;

  assign beta_rd = bwd_q[0].valid && bwd_q[0].first;
  assign beta_rd_window = bwd_q[0].last_window ? '0 : bwd_q[0].window + 1'b1;
  assign beta_take = bwd_q[1].valid && bwd_q[1].first;
  // The segment-end alpha is taken a cycle after the last forward step, with its correction
  assign alpha_wr = fwd_q[FwdAcsStage+1].valid && fwd_q[FwdAcsStage+1].last;

  wk_siso_bound #(
      .NumSiso    (NumSiso),
      .WindowWidth(WindowWidth)
  ) u_bound (
      .clk           (clk),
      .adv           (adv),
      .double_binary (db_q),
      .code          (code_q),
      .bank          (bank_q),
      .first_iter    (first_iter_q),
      .tail_beta     (tail_beta[code_q]),
      .beta_rd       (beta_rd),
      .beta_rd_window(beta_rd_window),
      .beta_take     (beta_take),
      .beta_take_last(bwd_q[1].last_window),
      .beta_start    (beta_start),
      .beta_wr       (beta_store_q),
      .beta_wr_window(beta_store_window_q),
      .beta_end      (beta_end),
      .alpha_wr      (alpha_wr),
      .alpha_end     (alpha_end),
      .alpha_start   (alpha_start)
  );

  // Decoders
  for (genvar lane = 0; lane < NumSiso; lane++) begin : g_siso
    // Each decoder keeps its own copy of the first-pair flags, which select the start metrics
    // of its recursions on the ACS path. The keep stops synthesis from joining the copies.
    (* keep *)logic bwd_first_q;
    (* keep *)logic fwd_first_q;

    always_ff @(posedge clk) begin
      if (!rst_n || ctl.abort) begin
        bwd_first_q <= 1'b0;
        fwd_first_q <= 1'b0;
      end else if (adv) begin
        bwd_first_q <= bwd_q[BwdDelay-1].first;
        fwd_first_q <= fwd_q[FwdAcsStage-1].first;
      end
    end

    wk_siso u_siso (
        .clk          (clk),
        .adv          (adv),
        .double_binary(db_q),
        .log_map      (log_map_q),
        .export_soft  (export_q),
        .rd_data_valid(smem.rd_data_valid),
        .rd_sys       (smem.rd_sys[lane]),
        .rd_par       (smem.rd_par[lane]),
        .rd_apr       (smem.rd_apr[lane]),
        .rd_apr11     (smem.rd_apr11[lane]),
        .rd_oth       (smem.rd_oth[lane]),
        .bwd_valid    (bwd_q[BwdDelay].valid),
        .bwd_first    (bwd_first_q),
        .rev_waddr    ({bwd_q[BwdDelay].window[0], bwd_q[BwdDelay].offset}),
        .beta_start   (beta_start[lane]),
        .beta_end     (beta_end[lane]),
        .rev_re       (fwd_q[0].valid),
        .rev_raddr    ({fwd_q[0].window[0], fwd_q[0].offset}),
        .fwd_valid    (fwd_q[FwdAcsStage].valid),
        .fwd_first    (fwd_first_q),
        .alpha_start  (alpha_start[lane]),
        .alpha_end    (alpha_end[lane]),
        .wr_ext       (smem.wr_ext[lane]),
        .wr_ext11     (smem.wr_ext11[lane]),
        .wr_dec       (smem.wr_dec[lane]),
        .wr_oth       (smem.wr_oth[lane]),
        .exp_sys      (smem.exp_sys[lane]),
        .exp_par      (smem.exp_par[lane])
    );
  end

endmodule

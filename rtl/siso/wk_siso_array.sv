// Array of NumSiso radix-4 max-log-MAP decoders running in lockstep.
// One slot counter sequences a half-iteration: read slot k of sub-window
// w = k/16 fetches a step pair in descending order for the backward pass,
// and the forward pass of the same sub-window reads the reversal buffers
// FwdOffset slots later, so that it overlaps the next backward pass. Every
// register of the array advances only in cycles without smem.stall.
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
  localparam int SlotWidth = $clog2((2 ** PairWidth) + FwdOffset + FwdDelay + 4);
  localparam int SlotWindowWidth = SlotWidth - PairOffsetWidth;
  localparam logic [SlotWidth-1:0] FwdSlot = SlotWidth'(FwdOffset);
  localparam logic [PairOffsetWidth-1:0] FullIndexMax = PairOffsetWidth'(SubWindowPairs - 1);

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic last_window;
    logic [WindowWidth-1:0] window;
    logic [PairOffsetWidth-1:0] offset;
  } bwd_tag_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [WindowWidth-1:0] window;
    logic [PairOffsetWidth-1:0] offset;
  } fwd_tag_t;

  logic adv;
  logic tail_busy;
  metric_vec_t [NumCodes-1:0] tail_beta;

  // Stall fans out to every register enable here. We keep it unregistered, because a local
  // copy would see it a cycle after the memories and the address generator do.
  assign adv = !smem.stall;

  // Half-iteration set-up
  logic start_pending_q;
  logic run_q;
  logic code_q;
  logic bank_q;
  logic first_iter_q;
  logic [WindowWidth-1:0] last_window_q;
  logic [PairOffsetWidth-1:0] last_offset_q;
  logic [SlotWidth-1:0] slot_q;
  logic hi_done_q;
  logic [PairWidth-1:0] pairs_m1;
  logic run_start;
  logic run_end;

  assign pairs_m1 = PairWidth'(ctl.seg_len >> 1) - 1'b1;

  always_ff @(posedge clk) begin
    if (ctl.hi_start) begin
      code_q <= ctl.hi_interleaved;
      bank_q <= ctl.hi_iter[0];
      first_iter_q <= (ctl.hi_iter == '0);
      last_window_q <= pairs_m1[PairWidth-1:PairOffsetWidth];
      last_offset_q <= pairs_m1[PairOffsetWidth-1:0];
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

  // Read slot: sub-windows ascending, pairs descending
  logic [SlotWindowWidth-1:0] rd_window;
  logic [PairOffsetWidth-1:0] rd_index;
  logic rd_last_window;
  logic [PairOffsetWidth-1:0] rd_index_max;
  bwd_tag_t rd_tag;

  assign rd_window = slot_q[SlotWidth-1:PairOffsetWidth];
  assign rd_index = slot_q[PairOffsetWidth-1:0];
  assign rd_last_window = (rd_window == SlotWindowWidth'(last_window_q));
  assign rd_index_max = rd_last_window ? last_offset_q : FullIndexMax;

  always_comb begin
    rd_tag.valid = run_q && (rd_window <= SlotWindowWidth'(last_window_q))
        && (rd_index <= rd_index_max);
    rd_tag.first = (rd_index == '0);
    rd_tag.last = (rd_index == rd_index_max);
    rd_tag.last_window = rd_last_window;
    rd_tag.window = rd_window[WindowWidth-1:0];
    rd_tag.offset = rd_index_max - rd_index;
  end

  // Forward slot: the same sub-window FwdOffset slots later, pairs ascending
  logic [SlotWidth-1:0] fwd_slot;
  logic [SlotWindowWidth-1:0] fwd_window;
  logic [PairOffsetWidth-1:0] fwd_index;
  logic fwd_last_window;
  logic [PairOffsetWidth-1:0] fwd_index_max;
  fwd_tag_t fwd_tag;

  assign fwd_slot = slot_q - FwdSlot;
  assign fwd_window = fwd_slot[SlotWidth-1:PairOffsetWidth];
  assign fwd_index = fwd_slot[PairOffsetWidth-1:0];
  assign fwd_last_window = (fwd_window == SlotWindowWidth'(last_window_q));
  assign fwd_index_max = fwd_last_window ? last_offset_q : FullIndexMax;

  always_comb begin
    fwd_tag.valid = run_q && (slot_q >= FwdSlot)
        && (fwd_window <= SlotWindowWidth'(last_window_q)) && (fwd_index <= fwd_index_max);
    fwd_tag.first = (fwd_window == '0) && (fwd_index == '0);
    fwd_tag.last = fwd_last_window && (fwd_index == fwd_index_max);
    fwd_tag.window = fwd_window[WindowWidth-1:0];
    fwd_tag.offset = fwd_index;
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
  assign smem.rd_pair = {bwd_q[0].window, bwd_q[0].offset};
  assign smem.wr_valid = fwd_q[FwdDelay].valid;
  assign smem.wr_pair = {fwd_q[FwdDelay].window, fwd_q[FwdDelay].offset};

  // Tail metrics
  wk_siso_tail u_tail (
      .clk      (clk),
      .rst_n    (rst_n),
      .adv      (adv),
      .start    (ctl.job_start),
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
  assign alpha_wr = fwd_q[FwdAcsStage].valid && fwd_q[FwdAcsStage].last;

  wk_siso_bound #(
      .NumSiso    (NumSiso),
      .WindowWidth(WindowWidth)
  ) u_bound (
      .clk           (clk),
      .adv           (adv),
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
        .rd_data_valid(smem.rd_data_valid),
        .rd_sys       (smem.rd_sys[lane]),
        .rd_par       (smem.rd_par[lane]),
        .rd_apr       (smem.rd_apr[lane]),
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
        .wr_dec       (smem.wr_dec[lane]),
        .wr_oth       (smem.wr_oth[lane])
    );
  end

endmodule

// Interleaver address generator: table, per-entry constants, read and write routes, stall.
// Routes for the next read and the next write wait at the head of two walk FIFOs. A step
// whose accesses collide or whose lanes fail the segment check, and every interleaved step
// under serialize, is split over two clocks by a registered stall after its transfer.
// A double-binary half-iteration walks couples: the walks and the set-up take N = K/2 and
// segments of L' = K/16 couples (K/(2*NumSiso)), and a step routes one couple per window.
module wk_il_agen
  import wk_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic                  clk,
    input logic                  rst_n,
          wk_tbl_if.agen         tbl,
          wk_mem_ctl_if.agen     mctl,
          wk_siso_mem_if.monitor smem,
          wk_route_if.agen       route
);
  localparam int SegWidth = (NumSiso > 1) ? $clog2(NumSiso) : 1;
  localparam int OffWidth = $clog2(KMax / NumSiso);
  localparam int PosWidth = SegWidth + OffWidth;
  localparam int PairWidth = $clog2(KMax / NumSiso / 2);
  localparam int SegShift = $clog2(NumSiso);

  // The lane rotation is its own inverse only up to eight segments
  if (NumSiso != 2 && NumSiso != 4 && NumSiso != 8) begin : g_bad_num_siso
    $error("wk_il_agen supports NumSiso of 2, 4 or 8");
  end

  wk_il_table u_table (
      .clk  (clk),
      .rst_n(rst_n),
      .tbl  (tbl)
  );

  // Half-iteration set-up. The walks start on prepare, or on a hi_start that no prepare
  // announced, and stall the SISO array only once hi_start has armed them. A walk loads its
  // start values in the start cycle, from the interface while its registers follow.
  logic prepared;
  logic walk_start;
  logic hi_interleaved;
  logic hi_serialize;
  logic hi_db;
  logic [KWidth-1:0] hi_k;
  logic cache_valid;
  logic [KWidth-1:0] cache_k;
  logic cache_db;
  il_entry_t cache_entry;
  logic setup_start;
  logic mctl_db;

  assign mctl_db = (mctl.code == CodeDoubleBinary);
  assign walk_start = mctl.prepare || (mctl.hi_start && !prepared);
  assign setup_start = walk_start &&
      (!cache_valid || mctl.k != cache_k || mctl_db != cache_db || mctl.entry != cache_entry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prepared <= 1'b0;
    end else if (mctl.prepare || mctl.hi_start) begin
      prepared <= mctl.prepare && !mctl.hi_start;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hi_interleaved <= 1'b0;
      hi_serialize <= 1'b0;
      hi_db <= 1'b0;
      hi_k <= '0;
      cache_valid <= 1'b0;
    end else if (walk_start) begin
      hi_interleaved <= mctl.interleaved;
      hi_serialize <= mctl.serialize && mctl.interleaved;
      hi_db <= mctl_db;
      hi_k <= mctl.k;
      cache_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (setup_start) begin
      cache_k <= mctl.k;
      cache_db <= mctl_db;
      cache_entry <= mctl.entry;
    end
  end

  logic setup_ready;
  logic [PosWidth-1:0] step_up;
  logic [PosWidth-1:0] step_down;
  logic [PosWidth-1:0] sub_step;
  logic [PosWidth-1:0] top_start;
  logic [PosWidth-1:0] last_start;
  logic [1:0][PosWidth-1:0] even_add;
  logic [1:0][PosWidth-1:0] odd_add;
  logic [NumSiso-1:0][SegWidth-1:0] rotation;
  logic [KWidth-1:0] plain_step_up;
  logic [KWidth-1:0] plain_step_down;
  logic [KWidth-1:0] plain_sub_step;
  logic [KWidth-1:0] plain_top_start;
  logic [KWidth-1:0] plain_last_start;
  logic [1:0][KWidth-1:0] plain_even_add;
  logic [1:0][KWidth-1:0] plain_odd_add;

  wk_il_setup #(
      .NumSiso(NumSiso)
  ) u_setup (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (setup_start),
      .db        (mctl_db),
      .k         (mctl_db ? (mctl.k >> 1) : mctl.k),
      .entry     (mctl.entry),
      .ready     (setup_ready),
      .step_up   (step_up),
      .step_down (step_down),
      .sub_step  (sub_step),
      .top_start (top_start),
      .last_start(last_start),
      .even_add  (even_add),
      .odd_add   (odd_add),
      .rotation  (rotation),

      .plain_step_up   (plain_step_up),
      .plain_step_down (plain_step_down),
      .plain_sub_step  (plain_sub_step),
      .plain_top_start (plain_top_start),
      .plain_last_start(plain_last_start),
      .plain_even_add  (plain_even_add),
      .plain_odd_add   (plain_odd_add)
  );

  // Values of the walks, taken from the interface in the start cycle. A double-binary walk
  // runs modulo N = K/2 over segments of L' couples, with as many steps as a binary one.
  logic walk_interleaved;
  logic walk_serialize;
  logic walk_db;
  logic [KWidth-1:0] walk_k;
  logic [KWidth-1:0] walk_n;
  logic [SegWidth-1:0] walk_p_low;
  logic walk_setup_ready;

  assign walk_interleaved = walk_start ? mctl.interleaved : hi_interleaved;
  assign walk_serialize = walk_start ? (mctl.serialize && mctl.interleaved) : hi_serialize;
  assign walk_db = walk_start ? mctl_db : hi_db;
  assign walk_k = walk_start ? mctl.k : hi_k;
  assign walk_n = walk_db ? (walk_k >> 1) : walk_k;
  assign walk_p_low = walk_start ? mctl.entry.p[SegWidth-1:0] : cache_entry.p[SegWidth-1:0];
  assign walk_setup_ready = setup_ready && !setup_start;

  logic [PairWidth:0] half_len;
  logic [ OffWidth:0] seg_len;

  assign seg_len  = (OffWidth + 1)'(walk_n >> SegShift);
  assign half_len = (PairWidth + 1)'(walk_k >> (SegShift + 1));

  // Read and write walks
  logic stall;
  logic rd_pop;
  logic wr_pop;
  logic rd_conflict;
  logic wr_conflict;
  logic rd_starve;
  logic wr_starve;

  assign rd_pop = smem.rd_valid && !stall && route.rd_valid;
  assign wr_pop = smem.wr_valid && !stall && route.wr_valid;

  wk_il_walk #(
      .NumSiso (NumSiso),
      .ReadSide(1'b1)
  ) u_rd_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (walk_start),
      .arm             (mctl.hi_start),
      .interleaved     (walk_interleaved),
      .db              (walk_db),
      .serialize       (walk_serialize),
      .half_len        (half_len),
      .seg_len         (seg_len),
      .setup_ready     (walk_setup_ready),
      .step            (step_down),
      .sub_step        (sub_step),
      .top_start       (top_start),
      .last_start      (last_start),
      .even_add        (even_add),
      .odd_add         (odd_add),
      .rotation        (rotation),
      .k               (walk_n),
      .p_low           (walk_p_low),
      .plain_step      (plain_step_down),
      .plain_sub_step  (plain_sub_step),
      .plain_top_start (plain_top_start),
      .plain_last_start(plain_last_start),
      .plain_even_add  (plain_even_add),
      .plain_odd_add   (plain_odd_add),
      .pop             (rd_pop),
      .head_valid      (route.rd_valid),
      .head_addr       (route.rd_addr),
      .head_odd        (route.rd_odd),
      .head_split      (route.rd_split),
      .head_conflict   (rd_conflict),
      .head_sel        (route.rd_sel),
      .starve_next     (rd_starve)
  );

  wk_il_walk #(
      .NumSiso (NumSiso),
      .ReadSide(1'b0)
  ) u_wr_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (walk_start),
      .arm             (mctl.hi_start),
      .interleaved     (walk_interleaved),
      .db              (walk_db),
      .serialize       (walk_serialize),
      .half_len        (half_len),
      .seg_len         (seg_len),
      .setup_ready     (walk_setup_ready),
      .step            (step_up),
      .sub_step        (sub_step),
      .top_start       (top_start),
      .last_start      (last_start),
      .even_add        (even_add),
      .odd_add         (odd_add),
      .rotation        (rotation),
      .k               (walk_n),
      .p_low           (walk_p_low),
      .plain_step      (plain_step_up),
      .plain_sub_step  (plain_sub_step),
      .plain_top_start (plain_top_start),
      .plain_last_start(plain_last_start),
      .plain_even_add  (plain_even_add),
      .plain_odd_add   (plain_odd_add),
      .pop             (wr_pop),
      .head_valid      (route.wr_valid),
      .head_addr       (route.wr_addr),
      .head_odd        (route.wr_odd),
      .head_split      (route.wr_split),
      .head_conflict   (wr_conflict),
      .head_sel        (route.wr_sel),
      .starve_next     (wr_starve)
  );

  // Stall and conflict pulse, both registered
  logic conflict;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall <= 1'b0;
      conflict <= 1'b0;
    end else begin
      stall <= rd_starve || wr_starve || (rd_pop && route.rd_split) || (wr_pop && route.wr_split);
      conflict <= (rd_pop && rd_conflict) || (wr_pop && wr_conflict);
    end
  end

  assign route.stall   = stall;
  assign mctl.conflict = conflict;
endmodule

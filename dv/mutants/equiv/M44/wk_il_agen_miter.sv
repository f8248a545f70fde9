// Address generator against its copy with row M44 applied, both driven by the same inputs
`define SAME(path) (u_gold.path == u_mutant.path)
`define SAME_WALK(walk) \
    `SAME(walk.state) && `SAME(walk.pair) && `SAME(walk.low) && `SAME(walk.top) && \
    `SAME(walk.plain_base) && `SAME(walk.plain_top) && `SAME(walk.seg_start) && \
    `SAME(walk.lane_rotation) && `SAME(walk.s1_valid) && `SAME(walk.s2_valid) && \
    `SAME(walk.s1_swap) && (!u_gold.walk.s1_valid || `SAME(walk.s1_pos)) && \
    `SAME(walk.s1_plain) && \
    `SAME(walk.s2_route) && `SAME(walk.s2_plain_seg) && `SAME(walk.armed) && \
    `SAME(walk.u_fifo.wr_ptr) && `SAME(walk.u_fifo.rd_ptr) && `SAME(walk.u_fifo.count) && \
    `SAME(walk.u_fifo.store[0]) && `SAME(walk.u_fifo.store[1]) && \
    `SAME(walk.u_fifo.store[2]) && `SAME(walk.u_fifo.store[3])

module wk_il_agen_miter
  import wk_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n,

    // Table ports
    input logic                       commit_valid,
    input logic                       commit_bank,
    input logic [TableIndexWidth-1:0] commit_index,
    input il_entry_t                  commit_entry,
    input logic [TableIndexWidth-1:0] rb_index,
    input logic                       rb_bank,
    input logic                       lk_valid,
    input logic                       lk_bank,
    input logic [TableIndexWidth-1:0] lk_index,

    // Half-iteration control
    input logic                    prepare,
    input logic                    hi_start,
    input logic                    buf_sel,
    input logic                    interleaved,
    input code_e                   code,
    input logic                    rd_copy,
    input logic                    apr_zero,
    input logic                    serialize,
    input logic [      KWidth-1:0] k,
    input logic [ SegLenWidth-1:0] seg_len,
    input il_entry_t               entry,
    input logic                    pl_valid,
    input logic                    pl_copy,

    // SISO requests
    input logic smem_stall,
    input logic smem_rd_valid,
    input logic smem_rd_data_valid,
    input logic smem_wr_valid
);
  localparam int SegShift = $clog2(NumSiso);
  localparam int OffWidth = $clog2(KMax / NumSiso);
  localparam logic [1:0] WalkIdle = 2'd0;
  localparam logic [1:0] WalkRun = 2'd2;
  localparam logic [2:0] SetupIdle = 3'd0;
  localparam logic [2:0] SetupDivide = 3'd1;
  localparam logic [2:0] SetupDouble = 3'd2;
  localparam logic [2:0] SetupNegate = 3'd3;
  localparam logic [2:0] SetupFinish = 3'd4;
  localparam int SegWidth = (NumSiso > 1) ? $clog2(NumSiso) : 1;

  typedef struct packed {
    logic commit_busy;
    il_entry_t rb_entry;
    logic rb_ok;
    logic rb_cf;
    logic lk_done;
    il_entry_t lk_entry;
    logic lk_ok;
    logic lk_cf;
  } table_answer_t;

  (* anyseq *) table_answer_t table_answer;

  wk_tbl_if tbl_gold ();
  wk_tbl_if tbl_mutant ();
  wk_mem_ctl_if #(.NumSiso(NumSiso)) mctl_gold ();
  wk_mem_ctl_if #(.NumSiso(NumSiso)) mctl_mutant ();
  wk_siso_mem_if #(.NumSiso(NumSiso)) smem_gold ();
  wk_siso_mem_if #(.NumSiso(NumSiso)) smem_mutant ();
  wk_route_if #(.NumSiso(NumSiso)) route_gold ();
  wk_route_if #(.NumSiso(NumSiso)) route_mutant ();

  wk_il_agen #(
      .NumSiso(NumSiso)
  ) u_gold (
      .clk  (clk),
      .rst_n(rst_n),
      .tbl  (tbl_gold.agen),
      .mctl (mctl_gold.agen),
      .smem (smem_gold.monitor),
      .route(route_gold.agen)
  );

  wk_il_agen_mutant #(
      .NumSiso(NumSiso)
  ) u_mutant (
      .clk  (clk),
      .rst_n(rst_n),
      .tbl  (tbl_mutant.agen),
      .mctl (mctl_mutant.agen),
      .smem (smem_mutant.monitor),
      .route(route_mutant.agen)
  );

  // Shared inputs

  assign tbl_gold.commit_valid = commit_valid;
  assign tbl_gold.commit_bank = commit_bank;
  assign tbl_gold.commit_index = commit_index;
  assign tbl_gold.commit_entry = commit_entry;
  assign tbl_gold.rb_index = rb_index;
  assign tbl_gold.rb_bank = rb_bank;
  assign tbl_gold.lk_valid = lk_valid;
  assign tbl_gold.lk_bank = lk_bank;
  assign tbl_gold.lk_index = lk_index;
  assign tbl_mutant.commit_valid = commit_valid;
  assign tbl_mutant.commit_bank = commit_bank;
  assign tbl_mutant.commit_index = commit_index;
  assign tbl_mutant.commit_entry = commit_entry;
  assign tbl_mutant.rb_index = rb_index;
  assign tbl_mutant.rb_bank = rb_bank;
  assign tbl_mutant.lk_valid = lk_valid;
  assign tbl_mutant.lk_bank = lk_bank;
  assign tbl_mutant.lk_index = lk_index;

  assign mctl_gold.prepare = prepare;
  assign mctl_gold.hi_start = hi_start;
  assign mctl_gold.buf_sel = buf_sel;
  assign mctl_gold.interleaved = interleaved;
  assign mctl_gold.code = code;
  assign mctl_gold.rd_copy = rd_copy;
  assign mctl_gold.apr_zero = apr_zero;
  assign mctl_gold.serialize = serialize;
  assign mctl_gold.k = k;
  assign mctl_gold.seg_len = seg_len;
  assign mctl_gold.entry = entry;
  assign mctl_gold.pl_valid = pl_valid;
  assign mctl_gold.pl_copy = pl_copy;
  assign mctl_mutant.prepare = prepare;
  assign mctl_mutant.hi_start = hi_start;
  assign mctl_mutant.buf_sel = buf_sel;
  assign mctl_mutant.interleaved = interleaved;
  assign mctl_mutant.code = code;
  assign mctl_mutant.rd_copy = rd_copy;
  assign mctl_mutant.apr_zero = apr_zero;
  assign mctl_mutant.serialize = serialize;
  assign mctl_mutant.k = k;
  assign mctl_mutant.seg_len = seg_len;
  assign mctl_mutant.entry = entry;
  assign mctl_mutant.pl_valid = pl_valid;
  assign mctl_mutant.pl_copy = pl_copy;

  assign smem_gold.stall = smem_stall;
  assign smem_gold.rd_valid = smem_rd_valid;
  assign smem_gold.rd_data_valid = smem_rd_data_valid;
  assign smem_gold.wr_valid = smem_wr_valid;
  assign smem_mutant.stall = smem_stall;
  assign smem_mutant.rd_valid = smem_rd_valid;
  assign smem_mutant.rd_data_valid = smem_rd_data_valid;
  assign smem_mutant.wr_valid = smem_wr_valid;

  // Every output of the two copies
  logic same_outputs;

  assign same_outputs = (tbl_gold.commit_busy == tbl_mutant.commit_busy) &&
      (tbl_gold.rb_entry == tbl_mutant.rb_entry) && (tbl_gold.rb_ok == tbl_mutant.rb_ok) &&
      (tbl_gold.rb_cf == tbl_mutant.rb_cf) && (tbl_gold.lk_done == tbl_mutant.lk_done) &&
      (tbl_gold.lk_entry == tbl_mutant.lk_entry) && (tbl_gold.lk_ok == tbl_mutant.lk_ok) &&
      (tbl_gold.lk_cf == tbl_mutant.lk_cf) && (mctl_gold.conflict == mctl_mutant.conflict) &&
      (route_gold.stall == route_mutant.stall) &&
      (route_gold.rd_valid == route_mutant.rd_valid) &&
      (route_gold.rd_addr == route_mutant.rd_addr) &&
      (route_gold.rd_odd == route_mutant.rd_odd) &&
      (route_gold.rd_split == route_mutant.rd_split) &&
      (route_gold.rd_sel == route_mutant.rd_sel) &&
      (route_gold.wr_valid == route_mutant.wr_valid) &&
      (route_gold.wr_addr == route_mutant.wr_addr) &&
      (route_gold.wr_odd == route_mutant.wr_odd) &&
      (route_gold.wr_split == route_mutant.wr_split) &&
      (route_gold.wr_sel == route_mutant.wr_sel);

  // Every register of the two copies but the read walk's base
  logic same_state;

  assign same_state = `SAME(prepared) && `SAME(hi_interleaved) && `SAME(hi_serialize) &&
      `SAME(hi_db) && `SAME(hi_k) && `SAME(cache_valid) && `SAME(cache_k) && `SAME(cache_db) &&
      `SAME(cache_entry) && `SAME(stall) && `SAME(conflict) &&
      `SAME(u_setup.state) && `SAME(u_setup.ready) && `SAME(u_setup.count) &&
      `SAME(u_setup.len) && `SAME(u_setup.remainder) && `SAME(u_setup.quotient) &&
      `SAME(u_setup.doubled) && `SAME(u_setup.two_p) && `SAME(u_setup.step) &&
      `SAME(u_setup.minus_step) && `SAME(u_setup.db_q) && `SAME(u_setup.entry_p_low) &&
      `SAME(u_setup.modulus) && `SAME(u_setup.plain_p) && `SAME(u_setup.plain_q_odd) &&
      `SAME(u_setup.plain_doubled) && `SAME(u_setup.plain_two_p) &&
      `SAME(u_setup.plain_step) && `SAME(u_setup.plain_minus_step) &&
      `SAME(u_setup.plain_last_top) && `SAME(u_setup.step_up) && `SAME(u_setup.step_down) &&
      `SAME(u_setup.sub_step) && `SAME(u_setup.top_start) && `SAME(u_setup.last_start) &&
      `SAME(u_setup.even_add) && `SAME(u_setup.odd_add) && `SAME(u_setup.rotation) &&
      `SAME(u_setup.plain_step_up) && `SAME(u_setup.plain_step_down) &&
      `SAME(u_setup.plain_sub_step) && `SAME(u_setup.plain_top_start) &&
      `SAME(u_setup.plain_last_start) && `SAME(u_setup.plain_even_add) &&
      `SAME(u_setup.plain_odd_add) &&
      `SAME_WALK(u_rd_walk) && `SAME_WALK(u_wr_walk) && `SAME(u_wr_walk.base);

  // Legal jobs only, as descriptor validation and the table commit pass them on: K a
  // multiple of 64 from 256 to 8,192, 1 <= P < n and every Q below n, n being K or K/2
  logic [KWidth-1:0] n;
  logic legal;

  assign n = (code == CodeDoubleBinary) ? (k >> 1) : k;
  assign legal = (k[5:0] == '0) && (k >= KWidth'(KMin)) && (k <= KWidth'(KMax)) &&
      (KWidth'(entry.p) >= KWidth'(1)) && (KWidth'(entry.p) < n) &&
      (KWidth'(entry.q[0]) < n) && (KWidth'(entry.q[1]) < n) && (KWidth'(entry.q[2]) < n) &&
      (KWidth'(entry.q[3]) < n);

  // The set-up's start positions, and what it was started with
  logic [KWidth-1:0] cache_n;
  logic setup_matches_cache;
  logic cache_legal;

  assign cache_n = u_gold.cache_db ? (u_gold.cache_k >> 1) : u_gold.cache_k;
  assign setup_matches_cache = (u_gold.u_setup.len == (OffWidth + 1)'(cache_n >> SegShift)) &&
      (u_gold.u_setup.db_q == u_gold.cache_db) && (u_gold.u_setup.modulus == cache_n) &&
      (u_gold.hi_k == u_gold.cache_k) && (u_gold.hi_db == u_gold.cache_db);
  assign cache_legal = (u_gold.cache_k[5:0] == '0) && (u_gold.cache_k >= KWidth'(KMin)) &&
      (u_gold.cache_k <= KWidth'(KMax)) && (KWidth'(u_gold.cache_entry.p) >= KWidth'(1)) &&
      (KWidth'(u_gold.cache_entry.p) < cache_n);

  // Set-up of a segment of 32. P is split into a segment and an offset below 32, and the
  // doublings then shift that pair left, so 32P ends as the segment P mod NumSiso at offset 0.
  logic short_setup;
  logic [KWidth-1:0] p_rest;
  logic [SegWidth+4:0] p_pos;
  logic [SegWidth+4:0] doubled_pos;

  assign short_setup = (u_gold.u_setup.len == 32);
  assign p_rest = u_gold.u_setup.remainder[4];
  assign p_pos = {u_gold.u_setup.quotient[4], p_rest[4:0]};
  assign doubled_pos = {u_gold.u_setup.doubled.seg, u_gold.u_setup.doubled.off[4:0]};

  // Both copies power up alike and start in reset
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (u_gold.walk_start) assume (legal);
    if (init) begin
      assume (!rst_n && same_state && `SAME(u_rd_walk.base) && `SAME(u_rd_walk.s1_pos) &&
          `SAME(u_wr_walk.s1_pos));
    end else begin
      assert (same_state);
      if (u_gold.cache_valid) assert (setup_matches_cache && cache_legal);
      // Counts of the set-up's steps
      if (u_gold.u_setup.state == SetupDivide) assert (u_gold.u_setup.count <= 3'(SegShift - 1));
      if (u_gold.u_setup.state == SetupDouble) assert (u_gold.u_setup.count <= 3'd4);
      if (u_gold.u_setup.state == SetupNegate || u_gold.u_setup.state == SetupFinish) begin
        assert (u_gold.u_setup.count == 3'd5);
      end
      // Steps of a set-up with segments of 32
      if (short_setup && u_gold.u_setup.state != SetupIdle) begin
        assert (p_rest[SegWidth-1:0] == u_gold.u_setup.entry_p_low);
      end
      if (short_setup && u_gold.u_setup.state == SetupDivide) begin
        assert (p_rest < (KWidth'(32) << (u_gold.u_setup.count + 3'd1)));
      end
      if (short_setup && u_gold.u_setup.state inside {SetupDouble, SetupNegate, SetupFinish}) begin
        assert (p_rest < KWidth'(32));
      end
      if (short_setup && u_gold.u_setup.state inside {SetupDouble, SetupNegate, SetupFinish} &&
          u_gold.u_setup.count != 3'd0) begin
        assert (u_gold.u_setup.doubled.off < 32);
        assert (doubled_pos == (SegWidth + 5)'(p_pos << u_gold.u_setup.count));
      end
      // A segment of 32 positions or couples
      if (u_gold.u_setup.ready && u_gold.u_setup.len == 32) begin
        assert (u_gold.u_setup.top_start == u_gold.u_setup.last_start);
      end
      if (u_gold.u_rd_walk.state != WalkIdle) assert (u_gold.cache_valid);
      if (u_gold.u_rd_walk.state == WalkRun && u_gold.hi_interleaved) begin
        assert (`SAME(u_rd_walk.base));
      end
    end
    assert (same_outputs);
  end

  // The mutated branch is reached: an interleaved read walk whose segment holds one sub-window
  always_comb begin
    cover (!init && u_gold.u_rd_walk.issue && u_gold.hi_interleaved &&
           u_gold.half_len == (u_gold.hi_db ? 32 : 16));
  end
endmodule

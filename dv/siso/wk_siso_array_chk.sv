// Handshake and ordering checks of the SISO array, bound into wk_siso_array. The span
// checks follow every add-compare-select of every decoder with exact integer metrics and
// reach the decoders through the array's own g_siso blocks.
module wk_siso_array_chk
  import wk_pkg::*;
  import wk_siso_pkg::*;
#(
    parameter int NumSiso   = 8,
    parameter int PairWidth = 9
) (
    input logic clk,
    input logic rst_n,

    // Control side
    input logic job_start,
    input logic hi_start,
    input code_e code,
    input logic [SegLenWidth-1:0] seg_len,
    input logic hi_done,
    input logic abort,
    input logic busy,

    // Memory side
    input logic stall,
    input logic rd_valid,
    input logic [PairWidth-1:0] rd_pair,
    input logic rd_data_valid,
    input logic wr_valid,
    input logic [PairWidth-1:0] wr_pair,
    input logic [NumSiso-1:0][1:0][ExtWidth-1:0] wr_ext,
    input logic [NumSiso-1:0][1:0] wr_dec,
    input logic [NumSiso-1:0][1:0] wr_oth,
    input logic exp_valid,
    input logic exp_parity2,
    input logic [PairWidth-1:0] exp_pair,
    input logic [NumSiso-1:0][1:0][LlrWidth-1:0] exp_sys,
    input logic [NumSiso-1:0][1:0][LlrWidth-1:0] exp_par,

    // Inside the array
    input logic rd_expected,
    input logic bound_rd,
    input logic bound_wr,
    input logic bound_code,
    input logic bound_bank,
    input logic bound_first_iter,
    input logic alpha_wr,
    input metric_vec_t [NumSiso-1:0] alpha_end,
    input logic rev_write,
    input logic rev_write_half,
    input logic rev_read,
    input logic rev_read_half
);
  int unsigned failures;

  // Half-iteration tracking
  logic active;
  logic db_q;
  logic [PairWidth:0] pairs;
  logic [PairWidth:0] rd_count;
  logic [PairWidth:0] wr_count;
  logic [PairWidth-1:0] rd_expected_pair;
  logic [PairWidth-1:0] wr_expected_pair;
  logic rd_transfer;
  logic wr_transfer;

  localparam int FlushWidth = $clog2(SisoRdLatency + 1);

  logic [FlushWidth-1:0] flush_left;

  assign rd_transfer = rd_valid && !stall;
  assign wr_transfer = wr_valid && !stall;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      active <= 1'b0;
      db_q <= 1'b0;
      pairs <= '0;
      rd_count <= '0;
      wr_count <= '0;
    end else begin
      if (hi_start) begin
        active <= 1'b1;
        db_q <= (code == CodeDoubleBinary);
        pairs <= (PairWidth + 1)'(seg_len >> 1);
        rd_count <= '0;
        wr_count <= '0;
      end else begin
        if (hi_done) begin
          active <= 1'b0;
        end
        if (rd_transfer) begin
          rd_count <= rd_count + 1'b1;
        end
        if (wr_transfer) begin
          wr_count <= wr_count + 1'b1;
        end
      end
    end
  end

  // Reads issued before an abort may still return data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_left <= '0;
    end else if (abort) begin
      flush_left <= FlushWidth'(SisoRdLatency);
    end else if (!stall && flush_left != '0) begin
      flush_left <= flush_left - 1'b1;
    end
  end

  // Expected read: sub-windows ascending, pairs or couples descending inside each
  always_comb begin
    logic [PairWidth:0] window_size;
    logic [PairWidth:0] window_base;
    logic [PairWidth:0] window_pairs;
    window_size = (PairWidth + 1)'(db_q ? DbSubWindowSlots : SubWindowPairs);
    window_base = rd_count & ~(window_size - 1'b1);
    window_pairs = (pairs - window_base >= window_size) ? window_size : pairs - window_base;
    rd_expected_pair = PairWidth'(window_base + window_pairs - 1'b1
        - (rd_count & (window_size - 1'b1)));
    wr_expected_pair = PairWidth'(wr_count);
  end

  // Reads in sub-window order
  a_rd_order :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      rd_transfer |-> active && rd_count < pairs && rd_pair == rd_expected_pair)
  else begin
    failures++;
    $error("read of pair %0d, expected %0d (read %0d of %0d)", rd_pair, rd_expected_pair, rd_count,
           pairs);
  end

  // Writes in ascending pair order
  a_wr_order :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      wr_transfer |-> active && wr_count < pairs && wr_pair == wr_expected_pair)
  else begin
    failures++;
    $error("write of pair %0d, expected %0d", wr_pair, wr_expected_pair);
  end

  // Outputs hold while stalled
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort) stall |=> $stable(
      rd_valid
  ) && $stable(
      rd_pair
  ))
  else begin
    failures++;
    $error("read request changed during a stall");
  end

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort) stall |=> $stable(
      wr_valid
  ) && $stable(
      wr_pair
  ) && $stable(
      wr_ext
  ) && $stable(
      wr_dec
  ) && $stable(
      wr_oth
  ))
  else begin
    failures++;
    $error("write changed during a stall");
  end

  // Exports go with the extrinsic writes, at the same pair, and hold while stalled. The
  // parity-2 flag follows hi_start, which may come in a stall between half-iterations.
  a_exp_with_write :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      exp_valid |-> wr_valid && exp_pair == wr_pair)
  else begin
    failures++;
    $error("export of pair %0d with write valid %0b of pair %0d", exp_pair, wr_valid, wr_pair);
  end

  a_exp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort) stall && exp_valid |=> $stable(
      exp_valid
  ) && $stable(
      exp_parity2
  ) && $stable(
      exp_sys
  ) && $stable(
      exp_par
  ))
  else begin
    failures++;
    $error("export changed during a stall");
  end

  // hi_done: a pulse, once per half-iteration, after every read and write
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || abort) hi_done |=> !hi_done)
  else begin
    failures++;
    $error("hi_done longer than one cycle");
  end

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      hi_done |-> active && rd_count == pairs && wr_count == pairs)
  else begin
    failures++;
    $error("hi_done after %0d reads and %0d writes of %0d pairs", rd_count, wr_count, pairs);
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || abort) hi_start |-> !active)
  else begin
    failures++;
    $error("hi_start during a half-iteration");
  end

  // The mode and export flag load at job_start, so a job must not start while the last
  // one's reads and writes, exports among them, are still in the pipeline
  a_job_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || abort) job_start |-> !active && !busy)
  else begin
    failures++;
    $error("job_start while the array is busy");
  end

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n || abort) (rd_valid || wr_valid) |-> busy)
  else begin
    failures++;
    $error("request while not busy");
  end

  // Read data returns when the array expects it
  a_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      !stall && flush_left == '0 |-> rd_data_valid == rd_expected)
  else begin
    failures++;
    $error("read data valid %0b, array expected %0b", rd_data_valid, rd_expected);
  end

  // Single-port boundary RAM
  a_bound_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(bound_rd && bound_wr))
  else begin
    failures++;
    $error("boundary RAM read and written in one cycle");
  end

  // Segment-end alpha. A half-iteration of code c and bank b starts from the alphas that the
  // last half-iteration of code c and bank !b stored, so that one must have stored them and
  // left them alone until its end: the alpha holds from the store to the next set-up. The
  // proof of mutant row M09 takes these three properties as its assumptions.
  logic setup_q;
  logic start_seen_q;
  logic alpha_hold_q;
  logic alpha_hold;
  logic alpha_hold_next;
  logic [1:0][1:0] alpha_stored_q;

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

  a_bound_setup :
  assert property (@(posedge clk) disable iff (!rst_n) !hi_start |=> $stable(
      {bound_code, bound_bank, bound_first_iter}
  ))
  else begin
    failures++;
    $error("boundary code, bank or first iteration changed outside a half-iteration set-up");
  end

  a_alpha_hold :
  assert property (@(posedge clk) disable iff (!rst_n) alpha_hold |-> $stable(alpha_end))
  else begin
    failures++;
    $error("segment-end alpha changed after its store in the same half-iteration");
  end

  a_alpha_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_seen_q && !bound_first_iter |-> alpha_stored_q[bound_code][!bound_bank])
  else begin
    failures++;
    $error("half-iteration of code %0d, bank %0d reads segment-end alphas never stored whole",
           bound_code, bound_bank);
  end

  // The forward pass never reads the reversal half that the backward pass is refilling
  a_rev_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      rev_write && rev_read |-> rev_write_half != rev_read_half)
  else begin
    failures++;
    $error("reversal buffer half read and written in one cycle");
  end

  // Nothing valid while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !rd_valid && !wr_valid && !hi_done)
  else begin
    failures++;
    $error("valid or pulse during reset");
  end

  // Span of every compare. Each recursion of each decoder is followed with exact integer
  // metrics, lifted from the start metrics at the first step of a pass, and the four
  // candidates of every state must span less than 512, which is where the modulo compare
  // stops being exact. The residues of the exact maxima must also be the metrics the
  // recursion keeps. In log-MAP mode the follower adds T(max - second largest) to each
  // maximum, and the term the recursion carries must be that T. In max-log mode it must
  // be zero.
  localparam int SpanLimit = 512;
  localparam int MetricMod = 2 ** MetricWidth;

  function automatic int signed_metric(metric_t value);
    return value[MetricWidth-1] ? int'(value) - MetricMod : int'(value);
  endfunction

  function automatic int max2(int x, int y);
    return (x > y) ? x : y;
  endfunction

  function automatic int min2(int x, int y);
    return (x < y) ? x : y;
  endfunction

  // Correction table of the code definition, at 4 units per nat
  function automatic int table_corr(int gap);
    if (gap == 0) return 3;
    if (gap <= 3) return 2;
    if (gap <= 8) return 1;
    return 0;
  endfunction

  int pass_max_span[2*NumSiso];
  int max_span;

  always_comb begin
    max_span = 0;
    for (int pass = 0; pass < 2 * NumSiso; pass++) begin
      if (pass_max_span[pass] > max_span) max_span = pass_max_span[pass];
    end
  end

  for (genvar lane = 0; lane < NumSiso; lane++) begin : g_lane
    for (genvar dir = 0; dir < 2; dir++) begin : g_dir
      logic valid;
      logic first;
      logic log_map;
      metric_vec_t metric_in;
      metric_vec_t metric_out;
      corr_vec_t corr_out;
      trans_vec_t branch;
      int lifted[NumStates];
      int shadow[NumStates];
      int step_in[NumStates];
      int high[NumStates];
      int low[NumStates];
      int corr[NumStates];
      int step_span;
      int max_span_q;
      logic step_match;

      if (dir == 0) begin : g_bwd
        assign valid = g_siso[lane].u_siso.bwd_valid;
        assign first = g_siso[lane].u_siso.bwd_first;
        assign metric_in = g_siso[lane].u_siso.beta_in;
        assign metric_out = g_siso[lane].u_siso.beta_next;
        assign corr_out = g_siso[lane].u_siso.beta_corr_next;
        assign branch = g_siso[lane].u_siso.bwd_trans_q;
      end else begin : g_fwd
        assign valid = g_siso[lane].u_siso.fwd_valid;
        assign first = g_siso[lane].u_siso.fwd_first;
        assign metric_in = g_siso[lane].u_siso.alpha_in;
        assign metric_out = g_siso[lane].u_siso.alpha_next;
        assign corr_out = g_siso[lane].u_siso.alpha_corr_next;
        assign branch = g_siso[lane].u_siso.fwd_trans_q;
      end

      assign log_map = g_siso[lane].u_siso.log_map;

      always_comb begin
        for (int state = 0; state < NumStates; state++) begin
          lifted[state]  = int'(metric_in[0]) + signed_metric(metric_in[state] - metric_in[0]);
          step_in[state] = first ? lifted[state] : shadow[state];
        end
      end

      for (genvar state = 0; state < NumStates; state++) begin : g_state
        int candidate[NumPaths];

        for (genvar n = 0; n < NumPaths; n++) begin : g_path
          localparam int Start = (dir == 1) ? merge_start(state, n) : state;
          localparam int Path = (dir == 1) ? merge_path(state, n) : n;
          localparam int Other = (dir == 1) ? Start : path_end(state, n);
          assign candidate[n] = step_in[Other] + signed_metric(branch[Start][Path]);
        end

        assign high[state] = max2(
            max2(candidate[0], candidate[1]), max2(candidate[2], candidate[3])
        );
        assign low[state] = min2(
            min2(candidate[0], candidate[1]), min2(candidate[2], candidate[3])
        );

        // Largest of the three candidates besides the first maximum
        always_comb begin
          int second;
          int winner;
          winner = 0;
          for (int n = 1; n < NumPaths; n++) begin
            if (candidate[n] > candidate[winner]) winner = n;
          end
          second = low[state];
          for (int n = 0; n < NumPaths; n++) begin
            if (n != winner) second = max2(second, candidate[n]);
          end
          corr[state] = log_map ? table_corr(high[state] - second) : 0;
        end
      end

      always_comb begin
        step_span  = 0;
        step_match = 1'b1;
        for (int state = 0; state < NumStates; state++) begin
          step_span = max2(step_span, high[state] - low[state]);
          if (metric_t'(high[state]) != metric_out[state]) step_match = 1'b0;
          if (corr_t'(corr[state]) != corr_out[state]) step_match = 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (!stall && valid) begin
          for (int state = 0; state < NumStates; state++) begin
            shadow[state] <= high[state] + corr[state];
          end
        end
      end

      // Largest span of the job
      always_ff @(posedge clk) begin
        if (!rst_n || job_start) begin
          max_span_q <= 0;
        end else if (!stall && valid && step_span > max_span_q) begin
          max_span_q <= step_span;
        end
      end

      assign pass_max_span[2*lane+dir] = max_span_q;

      a_span :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          !stall && valid |-> step_span < SpanLimit)
      else begin
        failures++;
        $error("decoder %0d %s recursion: candidates span %0d", lane, dir ? "forward" : "backward",
               step_span);
      end

      a_span_max :
      assert property (@(posedge clk) disable iff (!rst_n || abort) !stall && valid |-> step_match)
      else begin
        failures++;
        $error("decoder %0d %s recursion keeps a metric or correction other than the exact one",
               lane, dir ? "forward" : "backward");
      end
    end
  end

endmodule

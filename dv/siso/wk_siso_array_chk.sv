// Handshake and ordering checks of the SISO array, bound into wk_siso_array
module wk_siso_array_chk
  import wk_pkg::*;
#(
    parameter int NumSiso   = 8,
    parameter int PairWidth = 9
) (
    input logic clk,
    input logic rst_n,

    // Control side
    input logic hi_start,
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

    // Inside the array
    input logic rd_expected,
    input logic bound_rd,
    input logic bound_wr,
    input logic rev_write,
    input logic rev_write_half,
    input logic rev_read,
    input logic rev_read_half
);
  int unsigned failures;

  // Half-iteration tracking
  logic active;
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
      pairs <= '0;
      rd_count <= '0;
      wr_count <= '0;
    end else begin
      if (hi_start) begin
        active <= 1'b1;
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

  // Expected read: sub-windows ascending, pairs descending inside each
  always_comb begin
    logic [PairWidth:0] window_base;
    logic [PairWidth:0] window_pairs;
    window_base = rd_count & ~(PairWidth + 1)'(SubWindowPairs - 1);
    window_pairs = (pairs - window_base >= (PairWidth + 1)'(SubWindowPairs))
        ? (PairWidth + 1)'(SubWindowPairs) : pairs - window_base;
    rd_expected_pair = PairWidth'(window_base + window_pairs - 1'b1
        - (rd_count & (PairWidth + 1)'(SubWindowPairs - 1)));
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

  // Single-port reversal buffer halves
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

endmodule

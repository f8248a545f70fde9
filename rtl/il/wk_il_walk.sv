// Step walk of one access direction, giving each step its permutation, bank routes and
// conflict check. We step 2P*s in segment and offset form in the SISO order (sub-windows
// ascending with pairs descending inside for reads, ascending pairs for writes) and add the
// Q terms to get both positions of window 0, and every lane then sits at the same offset,
// rotated by P*d segments. A second walk in plain positions modulo K checks that each lane
// is routed to the segment its position lies in, and a step that fails is flagged and split
// like a collision. Routes queue in a short FIFO whose head serves the next transfer.
// A double-binary walk (db) runs over couples modulo N = K/2 with segments of L' = N/NumSiso
// couples: a step is one couple per window, stepped by P in sub-windows of 32 couples, with
// the Q term of its step mod 4. Both accesses of a step route the couple's pair offset and
// segment, the even access to the odd array and the odd access to the even array on odd
// interleaved steps (A/B swap), and the value-11 array follows the even access's route.
module wk_il_walk
  import wk_pkg::*;
#(
    parameter  int NumSiso   = 8,
    parameter  bit ReadSide  = 1'b1,
    localparam int SegWidth  = (NumSiso > 1) ? $clog2(NumSiso) : 1,
    localparam int OffWidth  = $clog2(KMax / NumSiso),
    localparam int PosWidth  = SegWidth + OffWidth,
    localparam int PairWidth = $clog2(KMax / NumSiso / 2)
) (
    input logic clk,
    input logic rst_n,

    // Half-iteration set-up
    input logic                              start,
    input logic                              arm,
    input logic                              interleaved,
    input logic                              db,
    input logic                              serialize,
    input logic [ PairWidth:0]               half_len,
    input logic [  OffWidth:0]               seg_len,
    input logic                              setup_ready,
    input logic [PosWidth-1:0]               step,
    input logic [PosWidth-1:0]               sub_step,
    input logic [PosWidth-1:0]               top_start,
    input logic [PosWidth-1:0]               last_start,
    input logic [         1:0][PosWidth-1:0] even_add,
    input logic [         1:0][PosWidth-1:0] odd_add,
    input logic [ NumSiso-1:0][SegWidth-1:0] rotation,

    // Lane check in plain positions
    input logic [  KWidth-1:0]             k,
    input logic [SegWidth-1:0]             p_low,
    input logic [  KWidth-1:0]             plain_step,
    input logic [  KWidth-1:0]             plain_sub_step,
    input logic [  KWidth-1:0]             plain_top_start,
    input logic [  KWidth-1:0]             plain_last_start,
    input logic [         1:0][KWidth-1:0] plain_even_add,
    input logic [         1:0][KWidth-1:0] plain_odd_add,

    // Route of the next transfer
    input  logic                                    pop,
    output logic                                    head_valid,
    output logic [1:0][PairWidth-1:0]               head_addr,
    output logic [1:0]                              head_odd,
    output logic                                    head_split,
    output logic                                    head_conflict,
    output logic [1:0][  NumSiso-1:0][SegWidth-1:0] head_sel,
    output logic                                    starve_next
);
  localparam int FifoDepth = 4;
  localparam int CountWidth = $clog2(FifoDepth + 1);
  localparam logic [PairWidth:0] SubPairsBinary = (PairWidth + 1)'(SubWindowPairs);
  localparam logic [PairWidth:0] SubPairsDb = (PairWidth + 1)'(DbSubWindowSteps);
  localparam logic [CountWidth-1:0] FifoSize = CountWidth'(FifoDepth);
  localparam int HitWidth = $clog2(2 * NumSiso + 1);

  typedef struct packed {
    logic [SegWidth-1:0] seg;
    logic [OffWidth-1:0] off;
  } pos_t;

  typedef struct packed {
    logic [1:0][PairWidth-1:0] addr;
    logic [1:0] odd;
    logic split;
    logic conflict;
    logic [1:0][NumSiso-1:0][SegWidth-1:0] sel;
  } route_t;

  function automatic pos_t pos_add(pos_t a, pos_t b, logic [OffWidth:0] length);
    logic [OffWidth+1:0] sum;
    logic [OffWidth-1:0] wrapped;
    logic carry;
    logic [SegWidth-1:0] carry_seg;
    pos_t result;
    sum = {2'b00, a.off} + {2'b00, b.off};
    wrapped = OffWidth'(sum - {1'b0, length});
    carry = (sum >= {1'b0, length});
    carry_seg = '0;
    carry_seg[0] = carry;
    result.off = carry ? wrapped : sum[OffWidth-1:0];
    result.seg = a.seg + b.seg + carry_seg;
    return result;
  endfunction

  function automatic logic [KWidth-1:0] plain_add(logic [KWidth-1:0] a, logic [KWidth-1:0] b,
                                                  logic [KWidth-1:0] k_value);
    logic [KWidth:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, k_value}) ? KWidth'(sum - {1'b0, k_value}) : sum[KWidth-1:0];
  endfunction

  typedef enum logic [1:0] {
    WalkIdle,
    WalkWait,
    WalkRun
  } walk_state_e;

  walk_state_e state;
  logic [PairWidth:0] pair;
  logic [PairWidth:0] low;
  pos_t base;
  pos_t top;
  logic issue;
  logic last_pair;
  logic next_is_last;
  logic [PairWidth:0] low_next;
  logic [PairWidth:0] sub_pairs;
  logic [PairWidth:0] sub_last;

  logic fifo_push;
  logic fifo_push_ready;
  logic [CountWidth-1:0] fifo_count;
  route_t fifo_in;
  route_t fifo_out;

  logic s1_valid;
  pos_t [1:0] s1_pos;
  logic [1:0][KWidth-1:0] s1_plain;
  logic s2_valid;
  route_t s2_route;
  logic [1:0][SegWidth-1:0] s2_plain_seg;

  logic [KWidth-1:0] plain_base;
  logic [KWidth-1:0] plain_top;
  logic [NumSiso-1:1][KWidth-1:0] seg_start;
  logic [NumSiso-1:0][SegWidth-1:0] lane_rotation;

  // Order of the walk, sub-windows of 16 pairs or 32 couples
  assign sub_pairs = db ? SubPairsDb : SubPairsBinary;
  assign sub_last = sub_pairs - 1'b1;
  assign low_next = low + sub_pairs;
  assign next_is_last = (low_next + sub_pairs >= half_len);
  if (ReadSide) begin : g_descending
    assign last_pair = (pair == low) && (low_next >= half_len);
  end else begin : g_ascending
    assign last_pair = (pair == half_len - 1'b1);
  end

  assign issue = (state == WalkRun)
      && (fifo_count + CountWidth'(s1_valid) + CountWidth'(s2_valid) < FifoSize);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WalkIdle;
    end else if (start) begin
      state <= (!interleaved || setup_ready) ? WalkRun : WalkWait;
    end else begin
      case (state)
        WalkIdle: begin
          state <= WalkIdle;
        end
        WalkWait: begin
          if (!interleaved || setup_ready) begin
            state <= WalkRun;
          end
        end
        WalkRun: begin
          if (issue && last_pair) begin
            state <= WalkIdle;
          end
        end
        default: begin
          state <= WalkIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start || state == WalkWait) begin
      low <= '0;
      top <= top_start;
      if (!ReadSide) begin
        pair <= '0;
        base <= '0;
      end else if (half_len > sub_pairs) begin
        pair <= sub_last;
        base <= top_start;
      end else begin
        pair <= half_len - 1'b1;
        base <= last_start;
      end
    end else if (issue) begin
      if (!ReadSide || pair != low) begin
        pair <= ReadSide ? pair - 1'b1 : pair + 1'b1;
        base <= pos_add(base, step, seg_len);
      end else if (next_is_last) begin
        low  <= low_next;
        pair <= half_len - 1'b1;
        base <= last_start;
      end else begin
        low  <= low_next;
        pair <= low_next + sub_last;
        base <= pos_add(top, sub_step, seg_len);
        top  <= pos_add(top, sub_step, seg_len);
      end
    end
  end

  // The same walk in plain positions
  always_ff @(posedge clk) begin
    if (start || state == WalkWait) begin
      plain_top <= plain_top_start;
      if (!ReadSide) begin
        plain_base <= '0;
      end else if (half_len > sub_pairs) begin
        plain_base <= plain_top_start;
      end else begin
        plain_base <= plain_last_start;
      end
      for (int segment = 1; segment < NumSiso; segment++) begin
        seg_start[segment] <= KWidth'(segment) * KWidth'(seg_len);
      end
      for (int lane = 0; lane < NumSiso; lane++) begin
        lane_rotation[lane] <= interleaved ? p_low * lane[SegWidth-1:0] : lane[SegWidth-1:0];
      end
    end else if (issue) begin
      if (!ReadSide || pair != low) begin
        plain_base <= plain_add(plain_base, plain_step, k);
      end else if (next_is_last) begin
        plain_base <= plain_last_start;
      end else begin
        plain_base <= plain_add(plain_top, plain_sub_step, k);
        plain_top  <= plain_add(plain_top, plain_sub_step, k);
      end
    end
  end

  // Positions of window 0. A double-binary step takes the Q term of its couple mod 4 and
  // has one position for both accesses, whose arrays swap on odd interleaved steps.
  logic s1_swap;
  pos_t db_add;
  logic [KWidth-1:0] plain_db_add;

  assign db_add = pair[0] ? odd_add[pair[1]] : even_add[pair[1]];
  assign plain_db_add = pair[0] ? plain_odd_add[pair[1]] : plain_even_add[pair[1]];

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_swap <= db && interleaved && pair[0];
      if (db) begin
        if (interleaved) begin
          s1_pos[0]   <= pos_add(base, db_add, seg_len);
          s1_pos[1]   <= pos_add(base, db_add, seg_len);
          s1_plain[0] <= plain_add(plain_base, plain_db_add, k);
          s1_plain[1] <= plain_add(plain_base, plain_db_add, k);
        end else begin
          s1_pos[0]   <= {SegWidth'(0), pair};
          s1_pos[1]   <= {SegWidth'(0), pair};
          s1_plain[0] <= KWidth'(pair);
          s1_plain[1] <= KWidth'(pair);
        end
      end else if (interleaved) begin
        s1_pos[0]   <= pos_add(base, even_add[pair[0]], seg_len);
        s1_pos[1]   <= pos_add(base, odd_add[pair[0]], seg_len);
        s1_plain[0] <= plain_add(plain_base, plain_even_add[pair[0]], k);
        s1_plain[1] <= plain_add(plain_base, plain_odd_add[pair[0]], k);
      end else begin
        s1_pos[0]   <= {SegWidth'(0), pair[OffWidth-2:0], 1'b0};
        s1_pos[1]   <= {SegWidth'(0), pair[OffWidth-2:0], 1'b1};
        s1_plain[0] <= KWidth'({pair[OffWidth-2:0], 1'b0});
        s1_plain[1] <= KWidth'({pair[OffWidth-2:0], 1'b1});
      end
    end
  end

  // Bank routing and the conflict detector. Hits count the accesses of every sub-bank: the
  // even and odd arrays of each segment, and for a double-binary step the value-11 array,
  // which takes the even access's route.
  logic [1:0][NumSiso-1:0][SegWidth-1:0] lane_seg;
  logic [1:0][NumSiso-1:0][SegWidth-1:0] seg_lane;
  logic [1:0] s1_odd;
  logic [1:0][NumSiso-1:0][HitWidth-1:0] hits;
  logic [NumSiso-1:0][HitWidth-1:0] hits11;
  logic collision;

  for (genvar t = 0; t < 2; t++) begin : g_odd
    assign s1_odd[t] = db ? (s1_swap ^ t[0]) : s1_pos[t].off[0];
  end

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      for (int lane = 0; lane < NumSiso; lane++) begin
        lane_seg[t][lane] = interleaved ? s1_pos[t].seg + rotation[lane] : lane[SegWidth-1:0];
        // d -> P*d mod NumSiso is its own inverse for odd P and NumSiso up to 8
        seg_lane[t][lane] = interleaved ? rotation[lane[SegWidth-1:0]-s1_pos[t].seg] :
            lane[SegWidth-1:0];
      end
    end

    hits = '0;
    for (int parity = 0; parity < 2; parity++) begin
      for (int segment = 0; segment < NumSiso; segment++) begin
        for (int t = 0; t < 2; t++) begin
          for (int lane = 0; lane < NumSiso; lane++) begin
            if (s1_odd[t] == parity[0] && lane_seg[t][lane] == segment[SegWidth-1:0]) begin
              hits[parity][segment] = hits[parity][segment] + 1'b1;
            end
          end
        end
      end
    end

    hits11 = '0;
    for (int segment = 0; segment < NumSiso; segment++) begin
      for (int lane = 0; lane < NumSiso; lane++) begin
        if (db && lane_seg[0][lane] == segment[SegWidth-1:0]) begin
          hits11[segment] = hits11[segment] + 1'b1;
        end
      end
    end

    collision = 1'b0;
    for (int parity = 0; parity < 2; parity++) begin
      for (int segment = 0; segment < NumSiso; segment++) begin
        if (hits[parity][segment] > HitWidth'(1'b1)) begin
          collision = 1'b1;
        end
      end
    end
    for (int segment = 0; segment < NumSiso; segment++) begin
      if (hits11[segment] > HitWidth'(1'b1)) begin
        collision = 1'b1;
      end
    end
  end

  // Segment of each plain position, from the segment starts
  logic [1:0][SegWidth-1:0] plain_seg;

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      plain_seg[t] = '0;
      for (int segment = 1; segment < NumSiso; segment++) begin
        if (s1_plain[t] >= seg_start[segment]) begin
          plain_seg[t] = plain_seg[t] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      for (int t = 0; t < 2; t++) begin
        s2_route.addr[t] <= db ? PairWidth'(s1_pos[t].off) : PairWidth'(s1_pos[t].off >> 1);
        s2_route.odd[t]  <= s1_odd[t];
      end
      s2_route.conflict <= collision;
      s2_route.split <= collision || (serialize && interleaved);
      s2_route.sel <= ReadSide ? lane_seg : seg_lane;
      s2_plain_seg <= plain_seg;
    end
  end

  // Lane check: lane d belongs to segment (seg + P*d) mod NumSiso
  logic [1:0][NumSiso-1:0][SegWidth-1:0] plain_lane_seg;
  logic misroute;

  always_comb begin
    misroute = 1'b0;
    for (int t = 0; t < 2; t++) begin
      for (int lane = 0; lane < NumSiso; lane++) begin
        plain_lane_seg[t][lane] = s2_plain_seg[t] + lane_rotation[lane];
        if (ReadSide) begin
          if (s2_route.sel[t][lane] != plain_lane_seg[t][lane]) begin
            misroute = 1'b1;
          end
        end else if (s2_route.sel[t][plain_lane_seg[t][lane]] != lane[SegWidth-1:0]) begin
          misroute = 1'b1;
        end
      end
    end
  end

  always_comb begin
    fifo_in = s2_route;
    fifo_in.conflict = s2_route.conflict || misroute;
    fifo_in.split = s2_route.split || misroute;
  end

  assign fifo_push = s2_valid && fifo_push_ready;

  wk_fifo #(
      .Width($bits(route_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (start),
      .push_valid(fifo_push),
      .push_ready(fifo_push_ready),
      .push_data (fifo_in),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (fifo_out),
      .count     (fifo_count)
  );

  assign head_addr = fifo_out.addr;
  assign head_odd = fifo_out.odd;
  assign head_split = fifo_out.split;
  assign head_conflict = fifo_out.conflict;
  assign head_sel = fifo_out.sel;

  // Stall while more routes are due and the FIFO runs dry, once armed
  logic armed;
  logic busy;
  logic [CountWidth-1:0] count_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else if (arm) begin
      armed <= 1'b1;
    end else if (start) begin
      armed <= 1'b0;
    end
  end

  assign busy = (state != WalkIdle) || s1_valid || s2_valid;
  assign count_next = fifo_count + CountWidth'(fifo_push) - CountWidth'(pop && head_valid);
  assign starve_next = (arm && start) || ((arm || (armed && !start)) && busy && count_next == '0);
endmodule

// Step walk of one access direction: permutation, bank routing and conflict check.
// We step 2P*s in segment and offset form in the SISO order (sub-windows ascending with
// pairs descending inside for reads, ascending pairs for writes) and add the Q terms to
// get both positions of window 0. Every lane then sits at the same offset, rotated by
// P*d segments. Routes queue in a short FIFO whose head serves the next transfer.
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
    input logic                              interleaved,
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
  localparam logic [PairWidth:0] SubPairs = (PairWidth + 1)'(SubWindowPairs);
  localparam logic [PairWidth:0] SubLast = (PairWidth + 1)'(SubWindowPairs - 1);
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

  logic fifo_push;
  logic fifo_push_ready;
  logic [CountWidth-1:0] fifo_count;
  route_t fifo_in;
  route_t fifo_out;

  logic s1_valid;
  pos_t [1:0] s1_pos;

  // Order of the walk
  assign low_next = low + SubPairs;
  assign next_is_last = (low_next + SubPairs >= half_len);
  if (ReadSide) begin : g_descending
    assign last_pair = (pair == low) && (low_next >= half_len);
  end else begin : g_ascending
    assign last_pair = (pair == half_len - 1'b1);
  end

  assign issue = (state == WalkRun) && (fifo_count + CountWidth'(s1_valid) < FifoSize);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WalkIdle;
    end else if (start) begin
      state <= WalkWait;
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
    if (state == WalkWait) begin
      low <= '0;
      top <= top_start;
      if (!ReadSide) begin
        pair <= '0;
        base <= '0;
      end else if (half_len > SubPairs) begin
        pair <= SubLast;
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
        pair <= low_next + SubLast;
        base <= pos_add(top, sub_step, seg_len);
        top  <= pos_add(top, sub_step, seg_len);
      end
    end
  end

  // Positions of window 0
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      if (interleaved) begin
        s1_pos[0] <= pos_add(base, even_add[pair[0]], seg_len);
        s1_pos[1] <= pos_add(base, odd_add[pair[0]], seg_len);
      end else begin
        s1_pos[0] <= {SegWidth'(0), pair[OffWidth-2:0], 1'b0};
        s1_pos[1] <= {SegWidth'(0), pair[OffWidth-2:0], 1'b1};
      end
    end
  end

  // Bank routing and the conflict detector
  logic [1:0][NumSiso-1:0][SegWidth-1:0] lane_seg;
  logic [1:0][NumSiso-1:0][SegWidth-1:0] seg_lane;
  logic [1:0][NumSiso-1:0][HitWidth-1:0] hits;
  logic collision;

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
            if (s1_pos[t].off[0] == parity[0] && lane_seg[t][lane] == segment[SegWidth-1:0]) begin
              hits[parity][segment] = hits[parity][segment] + 1'b1;
            end
          end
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
  end

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      fifo_in.addr[t] = PairWidth'(s1_pos[t].off >> 1);
      fifo_in.odd[t]  = s1_pos[t].off[0];
    end
    fifo_in.conflict = collision;
    fifo_in.split = collision || (serialize && interleaved);
    fifo_in.sel = ReadSide ? lane_seg : seg_lane;
  end

  assign fifo_push = s1_valid && fifo_push_ready;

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

  // Stall while more routes are due and the FIFO runs dry
  logic busy;
  logic [CountWidth-1:0] count_next;

  assign busy = (state != WalkIdle) || s1_valid;
  assign count_next = fifo_count + CountWidth'(fifo_push) - CountWidth'(pop && head_valid);
  assign starve_next = start || (busy && count_next == '0);
endmodule

// Circular-buffer walk of the rate recovery unit. Every cycle it cuts a chunk of up to eight
// positions of one column, in one segment unless span lets it take whole segments. A group of
// G columns fills one half of the double-buffered store, then the 12 tail positions follow.
module wk_rr_walk
  import wk_pkg::*;
#(
    parameter  int NumSiso    = 8,
    localparam int SegWidth   = (NumSiso > 1) ? $clog2(NumSiso) : 1,
    localparam int PosWidth   = $clog2(NcbMax + 1),
    localparam int DistWidth  = PosWidth + 1,
    localparam int RowWidth   = $clog2(KMax / 32 + 1),
    localparam int FirstWidth = 8,
    localparam int ChunkWidth = 8,
    localparam int CountWidth = $clog2(ChunkWidth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Job set-up
    input logic                        start,
    input logic                        stop,
    input logic        [ RowWidth-1:0] rows,
    input logic        [ RowWidth-1:0] seg_elems,
    input logic        [          1:0] group_log,
    input logic signed [DistWidth-1:0] wrap_end,
    input logic signed [DistWidth-1:0] k0,
    input logic signed [DistWidth-1:0] unwrap_end,
    input logic                        no_tail,
    input logic                        span,

    // Stall and its inputs
    input  logic hold,
    output logic active,
    output logic need_bytes,
    output logic in_tail,
    output logic fill_buf,

    // Chunk of this cycle, registered
    output logic                  chunk_valid,
    output logic [           1:0] chunk_region,
    output logic [CountWidth-1:0] chunk_rows,
    output logic [  SegWidth-1:0] chunk_seg,
    output logic [FirstWidth-1:0] chunk_first,
    output logic [           1:0] chunk_mod,
    output logic [ChunkWidth-1:0] chunk_flags,
    output logic                  chunk_buf,
    output logic                  chunk_group_last,
    output logic [           4:0] chunk_col_base,
    output logic [           3:0] chunk_tail_index
);
  localparam logic [1:0] RegionSys = 2'd0;
  localparam logic [1:0] RegionPar = 2'd1;
  localparam logic [1:0] RegionTail = 2'd2;
  localparam logic [1:0] RegionEnd = 2'd3;
  localparam logic [RowWidth-1:0] TailRows = RowWidth'(NumTail);
  logic [1:0] region;
  logic [4:0] column;
  logic [RowWidth-1:0] col_left;
  logic [RowWidth-1:0] seg_left;
  logic [SegWidth-1:0] seg;
  logic [FirstWidth-1:0] first;
  logic [1:0] elem_mod;
  logic signed [DistWidth-1:0] dist_wrap;
  logic signed [DistWidth-1:0] dist_k0;
  logic signed [DistWidth-1:0] dist_unwrap;

  logic advance;
  logic [RowWidth-1:0] cap;
  logic [RowWidth-1:0] len;
  logic [CountWidth-1:0] npos;
  logic signed [DistWidth-1:0] step;
  logic col_end;
  logic seg_end;
  logic group_end;
  logic [1:0] group_mask;
  logic [4:0] column_next;
  logic [4:0] col_rev;
  logic [4:0] col_rev_next;
  logic [1:0] mod_next_col;
  logic [1:0] mod_next_seg;
  logic [RowWidth-1:0] seg_elems_round;
  logic [RowWidth-1:0] seg_left_next_col;
  logic [RowWidth-1:0] seg_left_next_seg;
  logic [4:0] base_mask;
  logic [ChunkWidth-1:0] flags;

  function automatic logic [4:0] bit_reverse(input logic [4:0] value);
    return {value[0], value[1], value[2], value[3], value[4]};
  endfunction

  // Column in a group and where a column starts in segment 0
  assign group_mask = (group_log == 2'd0) ? 2'd0 : (group_log == 2'd1) ? 2'd1 : 2'd3;
  assign column_next = column + 5'd1;
  assign col_rev = bit_reverse(column);
  assign col_rev_next = bit_reverse(column_next);
  assign mod_next_col = 2'(col_rev_next >> (3'd5 - {1'b0, group_log})) & group_mask;
  assign seg_elems_round = seg_elems + RowWidth'(group_mask);
  assign seg_left_next_col = (seg_elems_round - RowWidth'(mod_next_col)) >> group_log;

  // A new segment starts at element (mod - M') mod G
  assign mod_next_seg = (elem_mod - seg_elems[1:0]) & group_mask;
  assign seg_left_next_seg = (seg_elems_round - RowWidth'(mod_next_seg)) >> group_log;
  assign base_mask = 5'h1f >> group_log;

  // Chunk length
  always_comb begin
    case (region)
      RegionSys: cap = RowWidth'(ChunkWidth);
      RegionPar: cap = RowWidth'(ChunkWidth / 2);
      default:   cap = RowWidth'(1);
    endcase
    len = cap;
    if (!span && seg_left < len) len = seg_left;
    if (col_left < len) len = col_left;
  end

  assign npos = (region == RegionPar) ? CountWidth'({len, 1'b0}) : CountWidth'(len);
  assign step = signed'(DistWidth'(npos));
  assign col_end = (len == col_left);
  assign seg_end = (len == seg_left);
  assign group_end = col_end && ((column[1:0] & group_mask) == group_mask);

  // Burst membership of each position of the chunk
  always_comb begin
    for (int j = 0; j < ChunkWidth; j++) begin
      logic signed [DistWidth-1:0] offset;
      offset = DistWidth'(j);
      flags[j] = (CountWidth'(unsigned'(j)) < npos) &&
          ((offset < dist_wrap) || (offset >= dist_k0 && offset < dist_unwrap));
    end
  end

  assign active = (region != RegionEnd);
  assign in_tail = (region == RegionTail);
  assign need_bytes = (dist_wrap > 0) || (dist_k0 < DistWidth'(ChunkWidth) && dist_unwrap > 0);
  assign advance = active && !hold;

  // Walk state
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      region <= RegionEnd;
      column <= '0;
      col_left <= '0;
      seg_left <= '0;
      seg <= '0;
      first <= '0;
      elem_mod <= '0;
      fill_buf <= 1'b0;
      dist_wrap <= '0;
      dist_k0 <= '0;
      dist_unwrap <= '0;
    end else if (start) begin
      region <= RegionSys;
      column <= '0;
      col_left <= rows;
      seg_left <= (seg_elems + RowWidth'(group_mask)) >> group_log;
      seg <= '0;
      first <= '0;
      elem_mod <= '0;
      fill_buf <= 1'b0;
      dist_wrap <= wrap_end;
      dist_k0 <= k0;
      dist_unwrap <= unwrap_end;
    end else if (advance) begin
      dist_wrap <= dist_wrap - step;
      dist_k0 <= dist_k0 - step;
      dist_unwrap <= dist_unwrap - step;
      if (col_end) begin
        seg <= '0;
        first <= '0;
        elem_mod <= mod_next_col;
        seg_left <= seg_left_next_col;
        column <= column_next;
        col_left <= rows;
        if (group_end) begin
          fill_buf <= !fill_buf;
        end
        if (region == RegionTail) begin
          region <= RegionEnd;
        end else if (column == 5'd31) begin
          if (region == RegionSys) begin
            region <= RegionPar;
          end else if (no_tail) begin
            region <= RegionEnd;  // double-binary: Ncb = 3K, no tail positions
          end else begin
            region   <= RegionTail;
            col_left <= TailRows;
            seg_left <= '1;
          end
        end
      end else if (span && len > seg_left) begin
        // Spanning chunks start at element 0 of a segment and end on a segment boundary
        seg <= seg + SegWidth'(len >> seg_elems[2:1]);
        col_left <= col_left - len;
      end else if (seg_end) begin
        seg <= seg + 1'b1;
        first <= '0;
        elem_mod <= mod_next_seg;
        seg_left <= seg_left_next_seg;
        col_left <= col_left - len;
      end else begin
        first <= first + FirstWidth'(len);
        seg_left <= seg_left - len;
        col_left <= col_left - len;
      end
    end
  end

  // Chunk register
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      chunk_valid <= 1'b0;
    end else begin
      chunk_valid <= advance;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      chunk_region <= region;
      chunk_rows <= CountWidth'(len);
      chunk_seg <= seg;
      chunk_first <= first;
      chunk_mod <= elem_mod;
      chunk_flags <= flags;
      chunk_buf <= fill_buf;
      chunk_group_last <= group_end && (region != RegionTail);
      chunk_col_base <= col_rev & base_mask;
      chunk_tail_index <= 4'(TailRows - col_left);
    end
  end
endmodule

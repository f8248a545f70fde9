// Rate matching of one encode job. The walk steps through the circular buffer
// from the redundancy version's start, one piece per clock: up to eight rows of
// one systematic column, up to sixteen interlaced parity positions of one
// column pair, or the twelve tail bits. The pieces go through a short FIFO to
// the packer, which writes them most significant bit first into output beats.
// A double-binary buffer has no tail region, and each parity bit read gets the
// zero-input response of its encoder's circulation state added.
module wk_enc_match
  import wk_pkg::*;
  import wk_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                      start,
    input logic                      start_slot,
    input code_e                     start_code,
    input logic  [       KWidth-1:0] start_k,
    input logic  [       EWidth-1:0] start_e,
    input logic  [              1:0] start_rv,
    input logic  [    AddrWidth-1:0] start_addr,
    input logic  [      NumTail-1:0] start_tail,
    input logic  [RscStateWidth-1:0] start_circ1,
    input logic  [RscStateWidth-1:0] start_circ2,
    input logic                      stop,

    output logic busy,
    output logic slot,
    output logic done,
    output logic done_error,
    output logic waiting,

    output logic                            store_re,
    output logic [1:0][StreamAddrWidth-1:0] store_addr,
    input  logic [1:0][      GroupBits-1:0] store_sys,
    input  logic [1:0][      GroupBits-1:0] store_par1,
    input  logic [1:0][      GroupBits-1:0] store_par2,

    wk_dma_wr_if.client enc_wr
);
  localparam int PieceDepth = 4;
  localparam int PieceCountWidth = $clog2(PieceDepth + 1);
  localparam int PieceWidth = ChunkBits + ChunkCountWidth + 1;
  localparam int AccBits = BeatBits + ChunkBits;
  localparam int PairBits = 2 * Lanes;
  localparam logic [ColumnWidth-1:0] LastColumn = ColumnWidth'(Columns - 1);
  localparam logic [ChunkCountWidth-1:0] SysPiece = ChunkCountWidth'(Lanes);
  localparam logic [ChunkCountWidth-1:0] ParPiece = ChunkCountWidth'(PairBits);
  localparam logic [ChunkCountWidth-1:0] TailPiece = ChunkCountWidth'(NumTail);
  localparam logic [FillWidth-1:0] FullBeat = FillWidth'(BeatBits);

  // Ncb/4 = 24R + 3 with R = K/32 rows and R >= 8, so every redundancy
  // version starts on a fixed column and row: rv 1 at systematic position
  // 24R + 3, rv 2 at parity pair 8R + 3, rv 3 at the second bit of pair 20R + 4.
  // A double-binary Ncb/4 is 24R, which starts on the same columns at row 0.
  localparam logic [ColumnWidth-1:0] Rv1Column = ColumnWidth'(24);
  localparam logic [RowWidth-1:0] Rv1Row = RowWidth'(3);
  localparam logic [ColumnWidth-1:0] Rv2Column = ColumnWidth'(8);
  localparam logic [RowWidth-1:0] Rv2Row = RowWidth'(3);
  localparam logic [ColumnWidth-1:0] Rv3Column = ColumnWidth'(20);
  localparam logic [RowWidth-1:0] Rv3Row = RowWidth'(4);

  typedef enum logic [1:0] {
    RegionSys,
    RegionPar,
    RegionTail
  } region_e;

  typedef enum logic [1:0] {
    MatchIdle,
    MatchRun,
    MatchDrain
  } match_state_e;

  typedef struct packed {
    logic [ChunkBits-1:0] bits;
    logic [ChunkCountWidth-1:0] count;
    logic last;
  } piece_t;

  match_state_e state;
  logic [RowWidth-1:0] rows;
  logic [NumTail-1:0] tail;
  code_e code;
  logic start_db;
  db_response_t response1;
  db_response_t response2;

  // Walk position
  region_e region;
  logic [ColumnWidth-1:0] column;
  logic [RowWidth-1:0] row;
  logic half;
  logic [EWidth-1:0] left;

  logic [ColumnWidth-1:0] data_column;
  logic [RowWidth-1:0] rows_avail;
  logic [RowWidth:0] par_avail;
  logic [ChunkCountWidth-1:0] piece_limit;
  logic [ChunkCountWidth-1:0] piece_count;
  logic [ChunkCountWidth:0] par_end;
  logic [RowWidth-1:0] row_next;
  logic column_end;
  logic issue;
  logic issue_last;
  logic [GroupWidth-1:0] group;
  logic [HalfGroupWidth-1:0] pair_even;
  logic [HalfGroupWidth-1:0] pair_odd;
  logic [Mod7Width-1:0] fix_phase;
  logic [Lanes-1:0] fix1;
  logic [Lanes-1:0] fix2;

  // Read stage, piece stage and FIFO
  logic read_valid;
  region_e read_region;
  logic [ChunkCountWidth-1:0] read_count;
  logic read_half;
  logic [LaneWidth-1:0] read_bit;
  logic [LaneWidth-1:0] read_row;
  logic read_group_odd;
  logic read_last;
  logic [Lanes-1:0] read_fix1;
  logic [Lanes-1:0] read_fix2;
  logic [Lanes-1:0] group_sys;
  logic [Lanes-1:0] group_par1;
  logic [Lanes-1:0] group_par2;
  logic [Lanes-1:0] row_sys;
  logic [Lanes-1:0] row_par1;
  logic [Lanes-1:0] row_par2;
  logic [PairBits-1:0] interlaced;
  logic [ChunkBits-1:0] piece_bits;
  logic [ChunkBits-1:0] piece_mask;
  logic piece_valid;
  piece_t piece;
  logic fifo_flush;
  logic fifo_valid;
  piece_t fifo_piece;
  logic [PieceCountWidth-1:0] fifo_count;
  logic fifo_pop;
  logic [PieceCountWidth:0] in_flight;
  logic room;

  // Packer and beat register
  logic [AccBits-1:0] acc;
  logic [FillWidth-1:0] fill;
  logic [AccBits-1:0] merged;
  logic [FillWidth-1:0] merged_fill;
  logic flush_pending;
  logic out_valid;
  logic [BeatBits-1:0] out_bits;
  logic [BeatCountWidth-1:0] out_count;
  logic out_last;
  logic out_fire;

  // Request and completion
  logic req_sent;
  logic data_done;
  logic done_seen;
  logic write_error;
  logic stop_now;
  logic req_fire;

  assign req_fire = enc_wr.req_valid && enc_wr.req_ready;
  // A stop withdraws a request that the client refuses, as in the load engine
  assign stop_now = busy && stop;

  // Piece size of this clock
  assign data_column = br5(column);
  assign rows_avail = rows - row;
  assign par_avail = {rows_avail, 1'b0} - (RowWidth + 1)'(half);
  assign piece_limit = half ? ParPiece - 1'b1 : ParPiece;

  always_comb begin
    case (region)
      RegionSys: begin
        piece_count = SysPiece;
        if (rows_avail < RowWidth'(SysPiece)) begin
          piece_count = ChunkCountWidth'(rows_avail);
        end
      end
      RegionPar: begin
        piece_count = piece_limit;
        if (par_avail < (RowWidth + 1)'(piece_limit)) begin
          piece_count = ChunkCountWidth'(par_avail);
        end
      end
      default: begin
        piece_count = TailPiece;
      end
    endcase
    if (left < EWidth'(piece_count)) begin
      piece_count = ChunkCountWidth'(left);
    end
  end

  assign par_end = (ChunkCountWidth + 1)'(half) + (ChunkCountWidth + 1)'(piece_count);
  assign row_next = (region == RegionSys) ? row + RowWidth'(piece_count)
      : row + RowWidth'(par_end >> 1);
  assign column_end = (row_next == rows);

  assign in_flight = (PieceCountWidth + 1)'(fifo_count) + (PieceCountWidth + 1)'(read_valid)
      + (PieceCountWidth + 1)'(piece_valid);
  assign room = (in_flight < (PieceCountWidth + 1)'(PieceDepth));
  assign issue = busy && !stop && (state == MatchRun) && room;
  assign issue_last = (left == EWidth'(piece_count));

  // Rows row to row+7 of the column lie in group row/8 and the next one
  assign group = row[LaneWidth+GroupWidth-1:LaneWidth];
  assign pair_odd = group[GroupWidth-1:1];
  assign pair_even = pair_odd + HalfGroupWidth'(group[0]);
  assign store_re = issue && (region != RegionTail);
  assign store_addr[0] = {slot, pair_even, data_column[ColumnWidth-1:LaneWidth]};
  assign store_addr[1] = {slot, pair_odd, data_column[ColumnWidth-1:LaneWidth]};

  // Circulation fix of the rows of a parity piece. Row row+i holds couple
  // 16(row+i) + column/2, Y in an even column and W in an odd one.
  function automatic logic [Lanes-1:0] row_fix(input logic [CirculationPeriod-1:0] pattern,
                                               input logic [Mod7Width-1:0] phase);
    logic [2*CirculationPeriod-1:0] doubled;
    logic [Lanes-1:0] fix;
    doubled = {pattern, pattern} >> phase;
    for (int i = 0; i < Lanes; i++) begin
      fix[i] = doubled[(2*i)%CirculationPeriod];
    end
    return fix;
  endfunction

  assign start_db = (start_code == CodeDoubleBinary);
  assign fix_phase = mod7(Mod7InWidth'({row, 1'b0}) + Mod7InWidth'(data_column[ColumnWidth-1:1]));
  assign fix1 = row_fix(data_column[0] ? response1.w : response1.y, fix_phase);
  assign fix2 = row_fix(data_column[0] ? response2.w : response2.y, fix_phase);

  // Walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= MatchIdle;
      busy <= 1'b0;
      slot <= 1'b0;
      region <= RegionSys;
      column <= '0;
      row <= '0;
      half <= 1'b0;
      left <= '0;
      read_valid <= 1'b0;
    end else begin
      read_valid <= issue;

      if (start) begin
        state <= MatchRun;
        busy <= 1'b1;
        slot <= start_slot;
        left <= start_e;
        read_valid <= 1'b0;
        case (start_rv)
          2'd0: begin
            region <= RegionSys;
            column <= '0;
            row <= '0;
            half <= 1'b0;
          end
          2'd1: begin
            region <= RegionSys;
            column <= Rv1Column;
            row <= start_db ? '0 : Rv1Row;
            half <= 1'b0;
          end
          2'd2: begin
            region <= RegionPar;
            column <= Rv2Column;
            row <= start_db ? '0 : Rv2Row;
            half <= 1'b0;
          end
          default: begin
            region <= RegionPar;
            column <= Rv3Column;
            row <= start_db ? '0 : Rv3Row;
            half <= !start_db;
          end
        endcase
      end else if (stop_now) begin
        state <= MatchIdle;
        busy <= 1'b0;
        read_valid <= 1'b0;
      end else if (busy) begin
        if (issue) begin
          left <= left - EWidth'(piece_count);
          if (issue_last) begin
            state <= MatchDrain;
          end
          case (region)
            RegionSys: begin
              row <= column_end ? '0 : row_next;
              if (column_end) begin
                column <= column + 1'b1;
                if (column == LastColumn) begin
                  region <= RegionPar;
                end
              end
            end
            RegionPar: begin
              row  <= column_end ? '0 : row_next;
              half <= par_end[0];
              if (column_end) begin
                column <= column + 1'b1;
                if (column == LastColumn) begin
                  region <= (code == CodeDoubleBinary) ? RegionSys : RegionTail;
                end
              end
            end
            default: begin
              region <= RegionSys;
              column <= '0;
              row <= '0;
              half <= 1'b0;
            end
          endcase
        end
        if (state == MatchDrain && data_done && done_seen) begin
          state <= MatchIdle;
          busy  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      rows <= RowWidth'(start_k >> ColumnWidth);
      tail <= start_tail;
      code <= start_code;
      response1 <= start_db ? zero_response(start_circ1) : '0;
      response2 <= start_db ? zero_response(start_circ2) : '0;
    end
  end

  // Read stage
  always_ff @(posedge clk) begin
    if (issue) begin
      read_region <= region;
      read_count <= piece_count;
      read_half <= half;
      read_bit <= data_column[LaneWidth-1:0];
      read_row <= row[LaneWidth-1:0];
      read_group_odd <= group[0];
      read_last <= issue_last;
      read_fix1 <= fix1;
      read_fix2 <= fix2;
    end
  end

  // Rows in order, then the piece in stream order from bit 0
  always_comb begin
    for (int b = 0; b < Lanes; b++) begin
      logic odd;
      odd = (LaneWidth'(b) < read_row) ? !read_group_odd : read_group_odd;
      group_sys[b] = store_sys[odd][{LaneWidth'(b), read_bit}];
      group_par1[b] = store_par1[odd][{LaneWidth'(b), read_bit}];
      group_par2[b] = store_par2[odd][{LaneWidth'(b), read_bit}];
    end
    for (int i = 0; i < Lanes; i++) begin
      logic [LaneWidth-1:0] position;
      position = read_row + LaneWidth'(i);
      row_sys[i] = group_sys[position];
      row_par1[i] = group_par1[position] ^ read_fix1[i];
      row_par2[i] = group_par2[position] ^ read_fix2[i];
      interlaced[2*i] = row_par1[i];
      interlaced[2*i+1] = row_par2[i];
    end
    case (read_region)
      RegionSys: piece_bits = ChunkBits'(row_sys);
      RegionPar: piece_bits = interlaced >> read_half;
      default:   piece_bits = ChunkBits'(tail);
    endcase
    piece_mask = ~({ChunkBits{1'b1}} << read_count);
  end

  assign fifo_flush = start || stop_now;

  always_ff @(posedge clk) begin
    if (!rst_n || fifo_flush) begin
      piece_valid <= 1'b0;
    end else begin
      piece_valid <= read_valid && busy && !stop;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      piece.bits  <= piece_bits & piece_mask;
      piece.count <= read_count;
      piece.last  <= read_last;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .Width(PieceWidth),
      .Depth(PieceDepth)
  ) u_pieces (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (fifo_flush),
      .push_valid(piece_valid),
      .push_ready(),
      .push_data (piece),
      .pop_valid (fifo_valid),
      .pop_ready (fifo_pop),
      .pop_data  (fifo_piece),
      .count     (fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Packer, with burst bit n at acc[n - bits already sent]
  assign out_fire = enc_wr.dat_valid && enc_wr.dat_ready;
  assign fifo_pop = busy && fifo_valid && !flush_pending && (!out_valid || out_fire);
  assign merged = acc | (AccBits'(fifo_piece.bits) << fill);
  assign merged_fill = fill + FillWidth'(fifo_piece.count);

  // Beat bytes carry the earliest bit in bit 7
  function automatic logic [BeatBits-1:0] beat_order(input logic [BeatBits-1:0] stream);
    logic [BeatBits-1:0] beat;
    for (int y = 0; y < BeatBytes; y++) begin
      for (int i = 0; i < 8; i++) begin
        beat[8*y+7-i] = stream[8*y+i];
      end
    end
    return beat;
  endfunction

  function automatic logic [BeatCountWidth-1:0] byte_count(input logic [FillWidth-1:0] bits);
    logic [FillWidth-1:0] rounded;
    rounded = bits + FillWidth'(7);
    return BeatCountWidth'(rounded >> 3);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || fifo_flush) begin
      out_valid <= 1'b0;
      fill <= '0;
      flush_pending <= 1'b0;
      acc <= '0;
    end else if (fifo_pop) begin
      if (merged_fill >= FullBeat) begin
        out_valid <= 1'b1;
        fill <= merged_fill - FullBeat;
        flush_pending <= fifo_piece.last && (merged_fill != FullBeat);
        acc <= merged >> BeatBits;
      end else if (fifo_piece.last) begin
        out_valid <= 1'b1;
        fill <= '0;
        acc <= '0;
      end else begin
        out_valid <= out_valid && !out_fire;
        fill <= merged_fill;
        acc <= merged;
      end
    end else if (flush_pending && (!out_valid || out_fire)) begin
      out_valid <= 1'b1;
      fill <= '0;
      flush_pending <= 1'b0;
      acc <= '0;
    end else if (out_fire) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      out_bits <= beat_order(merged[BeatBits-1:0]);
      if (merged_fill >= FullBeat) begin
        out_count <= BeatCountWidth'(BeatBytes);
        out_last  <= fifo_piece.last && (merged_fill == FullBeat);
      end else begin
        out_count <= byte_count(merged_fill);
        out_last  <= fifo_piece.last;
      end
    end else if (flush_pending && (!out_valid || out_fire)) begin
      out_bits  <= beat_order(acc[BeatBits-1:0]);
      out_count <= byte_count(fill);
      out_last  <= 1'b1;
    end
  end

  assign enc_wr.dat_valid = out_valid && req_sent && busy;
  assign enc_wr.dat_data  = out_bits;
  assign enc_wr.dat_count = out_count;
  assign enc_wr.dat_last  = out_last;
  assign enc_wr.stop      = 1'b0;

  // Request and write responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc_wr.req_valid <= 1'b0;
      enc_wr.abort <= 1'b0;
      req_sent <= 1'b0;
      data_done <= 1'b0;
      done_seen <= 1'b0;
      write_error <= 1'b0;
      done <= 1'b0;
      done_error <= 1'b0;
    end else begin
      enc_wr.abort <= 1'b0;
      done <= 1'b0;
      done_error <= 1'b0;
      if (start) begin
        enc_wr.req_valid <= 1'b1;
        req_sent <= 1'b0;
        data_done <= 1'b0;
        done_seen <= 1'b0;
        write_error <= 1'b0;
      end else if (stop_now) begin
        enc_wr.req_valid <= 1'b0;
        enc_wr.abort <= (req_sent || req_fire) && !done_seen && !enc_wr.done;
        req_sent <= 1'b0;
      end else if (busy) begin
        if (req_fire) begin
          enc_wr.req_valid <= 1'b0;
          req_sent <= 1'b1;
        end
        if (out_fire && out_last) begin
          data_done <= 1'b1;
        end
        if (req_sent && enc_wr.done) begin
          done_seen   <= 1'b1;
          write_error <= enc_wr.done_error;
        end
        if (state == MatchDrain && data_done && done_seen) begin
          done <= 1'b1;
          done_error <= write_error;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      enc_wr.req_addr <= start_addr;
      enc_wr.req_len  <= (XferLenWidth'(start_e) + XferLenWidth'(7)) >> 3;
    end
  end

  // Watchdog view: request refused, beat refused, or bursts out and no response arriving
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else begin
      waiting <= busy && !stop && !enc_wr.axi_beat
          && ((enc_wr.req_valid && !enc_wr.req_ready)
          || (enc_wr.dat_valid && !enc_wr.dat_ready)
          || (req_sent && !done_seen && enc_wr.axi_pending));
    end
  end
endmodule

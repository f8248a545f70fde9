// Double-buffered column store of the rate recovery unit. A chunk of one column and one
// segment is spread over eight banks, rotated by its segment number, so that a whole
// word (one element of every segment at a shared offset) can later be read from
// different banks in one cycle. A group is drained into the LLR buffer once its last
// chunk is written, while the walk fills the other half. For a write-back read-out the
// store runs the other way: the sequencer reads the buffer's words into a half, and the
// walk reads its chunks back out in circular-buffer order, the export area's words beside
// them in banks of their own. A spanning read-out at small K turns the rotation around so
// that a chunk over whole segments also reads eight different banks.
module wk_rr_store
  import wk_pkg::*;
#(
    parameter  int NumSiso    = 8,
    localparam int SegWidth   = (NumSiso > 1) ? $clog2(NumSiso) : 1,
    localparam int RowWidth   = $clog2(KMax / 32 + 1),
    localparam int FirstWidth = 8,
    localparam int ChunkWidth = 8,
    localparam int CountWidth = $clog2(ChunkWidth + 1),
    localparam int NumBanks   = 8,
    localparam int PairWidth  = $clog2(KMax / NumSiso / 2)
) (
    input logic clk,
    input logic rst_n,
    input logic stop,

    // Job constants
    input logic [RowWidth-1:0] seg_elems,
    input logic [         1:0] group_log,
    input logic                buf_sel,
    input logic                readout,
    input logic                refill_early,
    input logic                span,
    input logic                fill_start,

    // Chunk with its LLRs
    input logic                                chunk_valid,
    input logic [           1:0]               chunk_region,
    input logic [CountWidth-1:0]               chunk_rows,
    input logic [  SegWidth-1:0]               chunk_seg,
    input logic [FirstWidth-1:0]               chunk_first,
    input logic [           1:0]               chunk_mod,
    input logic                                chunk_buf,
    input logic                                chunk_group_last,
    input logic [           4:0]               chunk_col_base,
    input logic [           3:0]               chunk_tail_index,
    input logic [ChunkWidth-1:0][LlrWidth-1:0] chunk_llr,

    // Fill side status
    output logic drain_done,
    output logic drain_done_buf,
    output logic idle,
    output logic [1:0] half_full,

    // Read-out chunk, one cycle after the chunk
    output logic                                out_valid,
    output logic [ChunkWidth-1:0][LlrWidth-1:0] out_llr,
    output logic [ChunkWidth-1:0][LlrWidth-1:0] out_exp,

    wk_llr_wr_if.unit llr_wr,
    wk_llr_rb_if.unit llr_rb
);
  localparam logic [1:0] RegionPar = 2'd1;
  localparam logic [1:0] RegionTail = 2'd2;
  localparam int RbLatency = 2;

  // Deepest segment slice of one bank over every block size
  function automatic int slice_depth();
    int depth = 1;
    for (int k = KMin; k <= KMax; k += KStep) begin
      int seg_len = k / NumSiso;
      int glog = (seg_len % 32 == 0) ? 0 : (seg_len % 16 == 0) ? 1 : 2;
      int elems = seg_len / (32 >> glog);
      int group = 1 << glog;
      int max_q = 2 * ((elems + group - 1) / group) - 1;
      int need = (max_q / 8 + 1) * group;
      if (need > depth) depth = need;
    end
    return depth;
  endfunction

  localparam int SliceWidth = $clog2(slice_depth());
  localparam int BankAddrWidth = 1 + SegWidth + SliceWidth;

  // Bank write stage
  logic [NumBanks-1:0] wr_en;
  logic [NumBanks-1:0][BankAddrWidth-1:0] wr_addr;
  logic [NumBanks-1:0][LlrWidth-1:0] wr_data;
  logic wr_group_last;
  logic wr_buf;
  logic wr_par;
  logic [4:0] wr_col_base;
  logic [1:0] group_par;
  logic [1:0][4:0] group_col_base;

  logic [1:0] buf_full;
  logic [1:0] half_freeing;

  // Drain state
  logic drain_active;
  logic drain_buf;
  logic drain_par;
  logic [4:0] drain_col_base;
  logic [RowWidth-1:0] drain_word;
  logic drain_stream;
  logic drain_last;
  logic [NumBanks-1:0] rd_en;
  logic [NumBanks-1:0][BankAddrWidth-1:0] rd_addr;
  logic [NumBanks-1:0][LlrWidth-1:0] rd_data;
  logic [NumBanks-1:0] exp_wr_en;
  logic [NumBanks-1:0][BankAddrWidth-1:0] exp_wr_addr;
  logic [NumBanks-1:0][LlrWidth-1:0] exp_wr_data;
  logic [NumBanks-1:0][LlrWidth-1:0] exp_rd_data;
  logic [FirstWidth-1:0] drain_q;
  logic [1:0] drain_mod;

  // Read return stage
  logic ret_valid;
  logic [2:0] ret_rot;
  logic [1:0] ret_stream;
  logic [RowWidth+4:0] ret_offset;

  logic [1:0] group_mask;
  assign group_mask = (group_log == 2'd0) ? 2'd0 : (group_log == 2'd1) ? 2'd1 : 2'd3;

  // Spread a chunk over the banks: bank b takes element (b - segment - q0) mod 8
  logic [FirstWidth-1:0] base_q;
  logic [CountWidth-1:0] chunk_npos;
  logic [NumBanks-1:0] bank_en;
  logic [NumBanks-1:0][BankAddrWidth-1:0] bank_addr;
  logic [NumBanks-1:0][LlrWidth-1:0] bank_data;

  assign base_q = (chunk_region == RegionPar) ? {chunk_first[FirstWidth-2:0], 1'b0} : chunk_first;
  assign chunk_npos = (chunk_region == RegionPar) ? CountWidth'({chunk_rows, 1'b0}) : chunk_rows;

  // Spanning read-out: a segment holds E = 2^span_log elements of the column, and element q
  // of segment s sits in bank s + q*8/E, so a word and an aligned chunk both take eight banks
  logic [1:0] elem_log;
  logic [1:0] span_log;
  logic [1:0] drain_log;
  logic [2:0] drain_rot;
  logic [ChunkWidth-1:0][2:0] out_bank_next;

  assign elem_log = 2'(seg_elems >> 1);
  assign span_log = elem_log + 2'(chunk_region == RegionPar);

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic [2:0] elem;
      logic [2:0] offset;
      logic [2:0] seg_step;
      logic [2:0] span_q;
      logic [2:0] span_elem;
      logic [FirstWidth-1:0] q;
      elem = 3'(unsigned'(b) - 32'(chunk_seg)) - base_q[2:0];
      q = base_q + FirstWidth'(elem);
      bank_en[b] = chunk_valid && (chunk_region != RegionTail) && (CountWidth'(elem) < chunk_npos);
      bank_addr[b] = {
        chunk_buf, chunk_seg, (SliceWidth'(q >> 3) << group_log) | SliceWidth'(chunk_mod)
      };
      bank_data[b] = chunk_llr[elem];
      offset = 3'(unsigned'(b) - 32'(chunk_seg));
      seg_step = offset & (3'h7 >> span_log);
      span_q = offset >> (2'd3 - span_log);
      span_elem = (seg_step << span_log) | span_q;
      if (span) begin
        bank_en[b] = chunk_valid && (chunk_region != RegionTail)
            && (CountWidth'(span_elem) < chunk_npos);
        bank_addr[b] = {
          chunk_buf, SegWidth'(32'(chunk_seg) + 32'(seg_step)), SliceWidth'(chunk_mod)
        };
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ChunkWidth; e++) begin
      logic [2:0] span_q;
      span_q = 3'(e) & ~(3'h7 << span_log);
      out_bank_next[e] = 3'(32'(chunk_seg) + 32'(base_q[2:0]) + e);
      if (span) begin
        out_bank_next[e] = 3'(32'(chunk_seg) + (e >> span_log)) + (span_q << (2'd3 - span_log));
      end
    end
  end

  // Read-out fill: words return from the LLR buffer and go to the banks of their lanes
  logic [RbLatency:0] fill_valid;
  logic [RbLatency:0] fill_last;
  logic [RbLatency:0] fill_half;
  logic [RbLatency:0][2:0] fill_rot;
  logic [RbLatency:0][SliceWidth-1:0] fill_slice;
  logic [NumBanks-1:0] fill_en;
  logic [NumBanks-1:0][BankAddrWidth-1:0] fill_addr;
  logic [NumBanks-1:0][LlrWidth-1:0] fill_data;
  logic [NumBanks-1:0][LlrWidth-1:0] fill_exp;
  logic wr_fill_last;
  logic wr_fill_half;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic [2:0] lane;
      lane = 3'(unsigned'(b)) - fill_rot[RbLatency];
      fill_en[b] = fill_valid[RbLatency] && llr_rb.data_valid && (int'(lane) < NumSiso);
      fill_addr[b] = {fill_half[RbLatency], lane[SegWidth-1:0], fill_slice[RbLatency]};
      fill_data[b] = llr_rb.data[lane[SegWidth-1:0]];
      fill_exp[b] = llr_rb.exp_data[lane[SegWidth-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      wr_en <= '0;
      exp_wr_en <= '0;
      wr_group_last <= 1'b0;
      wr_fill_last <= 1'b0;
      llr_wr.tail_valid <= 1'b0;
    end else begin
      wr_group_last <= chunk_valid && chunk_group_last && !readout;
      wr_fill_last <= fill_valid[RbLatency] && fill_last[RbLatency];
      llr_wr.tail_valid <= chunk_valid && (chunk_region == RegionTail) && !readout;
      wr_en <= readout ? fill_en : bank_en;
      exp_wr_en <= readout ? fill_en : '0;
    end
  end

  always_ff @(posedge clk) begin
    wr_addr <= readout ? fill_addr : bank_addr;
    wr_data <= readout ? fill_data : bank_data;
    wr_fill_half <= fill_half[RbLatency];
    exp_wr_addr <= fill_addr;
    exp_wr_data <= fill_exp;
  end

  always_ff @(posedge clk) begin
    wr_buf <= chunk_buf;
    wr_par <= (chunk_region == RegionPar);
    wr_col_base <= chunk_col_base;
    llr_wr.tail_index <= chunk_tail_index;
    llr_wr.tail_data <= chunk_llr[0];
  end

  // Banks
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    wk_ram_1r1w #(
        .Width(LlrWidth),
        .Depth(1 << BankAddrWidth)
    ) u_bank (
        .clk  (clk),
        .we   (wr_en[b]),
        .waddr(wr_addr[b]),
        .wdata(wr_data[b]),
        .re   (rd_en[b]),
        .raddr(rd_addr[b]),
        .rdata(rd_data[b])
    );
  end

  // Export banks, filled only by a read-out
  for (genvar b = 0; b < NumBanks; b++) begin : g_exp_bank
    wk_ram_1r1w #(
        .Width(LlrWidth),
        .Depth(1 << BankAddrWidth)
    ) u_bank (
        .clk  (clk),
        .we   (exp_wr_en[b]),
        .waddr(exp_wr_addr[b]),
        .wdata(exp_wr_data[b]),
        .re   (rd_en[b] && readout),
        .raddr(rd_addr[b]),
        .rdata(exp_rd_data[b])
    );
  end

  // Group hand-over: the group is full once its last chunk is in the banks. In a
  // read-out a half is full once its last word is in, and free again once the walk
  // has read the last chunk of its group.
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      buf_full <= '0;
    end else begin
      for (int f = 0; f < 2; f++) begin
        if (readout) begin
          if (wr_fill_last && wr_fill_half == 1'(unsigned'(f))) begin
            buf_full[f] <= 1'b1;
          end else if (chunk_valid && chunk_group_last && chunk_buf == 1'(unsigned'(f))) begin
            buf_full[f] <= 1'b0;
          end
        end else if (wr_group_last && wr_buf == 1'(unsigned'(f))) begin
          buf_full[f] <= 1'b1;
        end else if (drain_active && drain_last && drain_buf == 1'(unsigned'(f))) begin
          buf_full[f] <= 1'b0;
        end
      end
    end
  end

  // An export read-out refills a half in the cycle its last chunk is read, and hands it
  // to the walk in the cycle its last word is written, because at small K a parity group
  // takes about as long to fill as the walk takes to read the other half. Neither races:
  // the first word lands four cycles after the last read, and the walk's first read of
  // the half comes a cycle after its last write.
  always_comb begin
    for (int f = 0; f < 2; f++) begin
      half_freeing[f] = refill_early && chunk_valid && chunk_group_last
          && chunk_buf == 1'(unsigned'(f));
      half_full[f] = buf_full[f] || (refill_early && wr_fill_last
          && wr_fill_half == 1'(unsigned'(f)));
    end
  end

  // Groups of a read-out in walk order: systematic columns, then parity columns
  logic fill_run;
  logic [1:0] fill_busy;
  logic fill_par;
  logic [4:0] fill_col;
  logic [4:0] fill_col_next;
  logic [4:0] fill_col_base;
  logic [4:0] base_mask;

  function automatic logic [4:0] bit_reverse(input logic [4:0] value);
    return {value[0], value[1], value[2], value[3], value[4]};
  endfunction

  assign base_mask = 5'h1f >> group_log;
  assign fill_col_next = fill_col + (5'd1 << group_log);
  assign fill_col_base = bit_reverse(fill_col) & base_mask;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      fill_run <= 1'b0;
      fill_par <= 1'b0;
      fill_col <= '0;
    end else if (fill_start) begin
      fill_run <= 1'b1;
      fill_par <= 1'b0;
      fill_col <= '0;
    end else if (readout && drain_active && drain_last) begin
      fill_col <= fill_col_next;
      if (fill_col_next == '0) begin
        fill_par <= 1'b1;
        fill_run <= !fill_par;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_group_last) begin
      group_par[wr_buf] <= wr_par;
      group_col_base[wr_buf] <= wr_col_base;
    end
  end

  // Drain words in offset order, parity words as stream 1 then 2 of each offset
  assign drain_q = drain_par ? FirstWidth'({drain_word >> group_log, drain_stream})
                             : FirstWidth'(drain_word >> group_log);
  assign drain_mod = drain_word[1:0] & group_mask;
  assign drain_last = (drain_word == seg_elems - 1'b1) && (!drain_par || drain_stream);

  always_ff @(posedge clk) begin
    if (!rst_n || stop || fill_start) begin
      drain_active <= 1'b0;
      drain_buf <= 1'b0;
      drain_par <= 1'b0;
      drain_col_base <= '0;
      drain_word <= '0;
      drain_stream <= 1'b0;
    end else if (!drain_active) begin
      if (readout ? (fill_run && (!buf_full[drain_buf] || half_freeing[drain_buf])
                     && !fill_busy[drain_buf])
                  : buf_full[drain_buf]) begin
        drain_active <= 1'b1;
        drain_par <= readout ? fill_par : group_par[drain_buf];
        drain_col_base <= readout ? fill_col_base : group_col_base[drain_buf];
        drain_word <= '0;
        drain_stream <= 1'b0;
      end
    end else if (drain_last) begin
      drain_active <= 1'b0;
      drain_buf <= !drain_buf;
    end else if (drain_par && !drain_stream) begin
      drain_stream <= 1'b1;
    end else begin
      drain_stream <= 1'b0;
      drain_word   <= drain_word + 1'b1;
    end
  end

  logic [SliceWidth-1:0] drain_slice;
  assign drain_log = elem_log + 2'(drain_par);
  assign drain_rot = span ? drain_q[2:0] << (2'd3 - drain_log) : drain_q[2:0];
  assign drain_slice = (SliceWidth'(drain_q >> 3) << group_log) | SliceWidth'(drain_mod);

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic [2:0] lane;
      lane = 3'(unsigned'(b)) - drain_q[2:0];
      if (readout) begin
        rd_en[b]   = bank_en[b];
        rd_addr[b] = bank_addr[b];
      end else begin
        rd_en[b]   = drain_active && (int'(lane) < NumSiso);
        rd_addr[b] = {drain_buf, lane[SegWidth-1:0], drain_slice};
      end
    end
  end

  // A half whose words are still on their way is not refilled
  always_comb begin
    fill_busy = '0;
    for (int stage = 0; stage <= RbLatency; stage++) begin
      if (fill_valid[stage]) fill_busy[fill_half[stage]] = 1'b1;
    end
    if (wr_fill_last) fill_busy[wr_fill_half] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      ret_valid <= 1'b0;
    end else begin
      ret_valid <= drain_active;
    end
  end

  // Read-out requests leave at the return stage, their bank addresses follow the data
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      fill_valid <= '0;
    end else begin
      fill_valid <= {fill_valid[RbLatency-1:0], drain_active && readout};
    end
  end

  always_ff @(posedge clk) begin
    fill_last  <= {fill_last[RbLatency-1:0], drain_last};
    fill_half  <= {fill_half[RbLatency-1:0], drain_buf};
    fill_rot   <= {fill_rot[RbLatency-1:0], drain_rot};
    fill_slice <= {fill_slice[RbLatency-1:0], drain_slice};
  end

  assign llr_rb.valid = fill_valid[0];
  assign llr_rb.buf_sel = buf_sel;
  assign llr_rb.stream = ret_stream;
  assign llr_rb.pair = PairWidth'(ret_offset >> 1);
  assign llr_rb.odd = ret_offset[0];

  always_ff @(posedge clk) begin
    ret_rot <= drain_q[2:0];
    ret_stream <= drain_par ? {drain_stream, !drain_stream} : 2'd0;
    ret_offset <= ((RowWidth + 5)'(drain_word) << (3'd5 - {1'b0, group_log})) |
        (RowWidth + 5)'(drain_col_base);
  end

  // Word out, lanes back in segment order
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      llr_wr.valid <= 1'b0;
    end else begin
      llr_wr.valid <= ret_valid && !readout;
    end
  end

  always_ff @(posedge clk) begin
    llr_wr.buf_sel <= buf_sel;
    llr_wr.stream <= ret_stream;
    llr_wr.pair <= PairWidth'(ret_offset >> 1);
    llr_wr.odd <= ret_offset[0];
    for (int d = 0; d < NumSiso; d++) begin
      llr_wr.data[d] <= rd_data[ret_rot+3'(unsigned'(d))];
    end
  end

  // Read-out chunks leave one cycle after their bank read, lanes back in position order
  logic out_tail;
  logic [ChunkWidth-1:0][2:0] out_bank;
  logic [LlrWidth-1:0] out_tail_llr;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= chunk_valid && readout;
    end
  end

  always_ff @(posedge clk) begin
    out_tail <= (chunk_region == RegionTail);
    out_bank <= out_bank_next;
    out_tail_llr <= '0;
    for (int m = 0; m < NumTail; m++) begin
      if (chunk_tail_index == 4'(m)) out_tail_llr <= llr_rb.tail[m];
    end
  end

  always_comb begin
    for (int e = 0; e < ChunkWidth; e++) begin
      if (out_tail) begin
        out_llr[e] = (e == 0) ? out_tail_llr : '0;
        out_exp[e] = '0;
      end else begin
        out_llr[e] = rd_data[out_bank[e]];
        out_exp[e] = exp_rd_data[out_bank[e]];
      end
    end
  end

  assign drain_done = drain_active && drain_last;
  assign drain_done_buf = drain_buf;
  assign idle = !drain_active && !ret_valid && !llr_wr.valid && (buf_full == '0) && (wr_en == '0)
      && !wr_group_last && !llr_wr.tail_valid && (fill_valid == '0) && !wr_fill_last
      && !fill_run && !out_valid;
endmodule

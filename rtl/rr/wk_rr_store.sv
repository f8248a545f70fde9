// Double-buffered column store of the rate recovery unit. A chunk of one column and one
// segment is spread over eight banks, rotated by its segment number, so that a whole
// word (one element of every segment at a shared offset) can later be read from
// different banks in one cycle. A group is drained into the LLR buffer once its last
// chunk is written, while the walk fills the other half.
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

    wk_llr_wr_if.unit llr_wr
);
  localparam logic [1:0] RegionPar = 2'd1;
  localparam logic [1:0] RegionTail = 2'd2;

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

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic [2:0] elem;
      logic [FirstWidth-1:0] q;
      elem = 3'(unsigned'(b) - 32'(chunk_seg)) - base_q[2:0];
      q = base_q + FirstWidth'(elem);
      bank_en[b] = chunk_valid && (chunk_region != RegionTail) && (CountWidth'(elem) < chunk_npos);
      bank_addr[b] = {
        chunk_buf, chunk_seg, (SliceWidth'(q >> 3) << group_log) | SliceWidth'(chunk_mod)
      };
      bank_data[b] = chunk_llr[elem];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      wr_en <= '0;
      wr_group_last <= 1'b0;
      llr_wr.tail_valid <= 1'b0;
    end else begin
      wr_group_last <= chunk_valid && chunk_group_last;
      llr_wr.tail_valid <= chunk_valid && (chunk_region == RegionTail);
      wr_en <= bank_en;
    end
  end

  always_ff @(posedge clk) begin
    wr_addr <= bank_addr;
    wr_data <= bank_data;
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

  // Group hand-over: the group is full once its last chunk is in the banks
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      buf_full <= '0;
    end else begin
      for (int f = 0; f < 2; f++) begin
        if (wr_group_last && wr_buf == 1'(unsigned'(f))) begin
          buf_full[f] <= 1'b1;
        end else if (drain_active && drain_last && drain_buf == 1'(unsigned'(f))) begin
          buf_full[f] <= 1'b0;
        end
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
    if (!rst_n || stop) begin
      drain_active <= 1'b0;
      drain_buf <= 1'b0;
      drain_par <= 1'b0;
      drain_col_base <= '0;
      drain_word <= '0;
      drain_stream <= 1'b0;
    end else if (!drain_active) begin
      if (buf_full[drain_buf]) begin
        drain_active <= 1'b1;
        drain_par <= group_par[drain_buf];
        drain_col_base <= group_col_base[drain_buf];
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

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic [2:0] lane;
      lane = 3'(unsigned'(b)) - drain_q[2:0];
      rd_en[b] = drain_active && (int'(lane) < NumSiso);
      rd_addr[b] = {
        drain_buf,
        lane[SegWidth-1:0],
        (SliceWidth'(drain_q >> 3) << group_log) | SliceWidth'(drain_mod)
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      ret_valid <= 1'b0;
    end else begin
      ret_valid <= drain_active;
    end
  end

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
      llr_wr.valid <= ret_valid;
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

  assign drain_done = drain_active && drain_last;
  assign drain_done_buf = drain_buf;
  assign idle = !drain_active && !ret_valid && !llr_wr.valid && (buf_full == '0) && (wr_en == '0)
      && !wr_group_last && !llr_wr.tail_valid;
endmodule

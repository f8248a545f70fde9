// Channel LLR buffers, extrinsic copies and the step crossbars of the decoder core.
// Every array word holds all segments at one offset, so an access is always a whole word
// and the crossbars turn segments into SISO lanes. Reads run through four registered
// stages (RAM, step word, crossbar, output) that hold while stall is high. A split step
// makes its second RAM access in the stall cycle and parks the first word meanwhile.
// Each extrinsic copy also has a third array for the double-binary value of couple value
// 11, at the same offsets and on the even access's crossbar route, which is the route of
// both accesses in a double-binary step. It is never swapped, is read with the first
// access of a step and written with the first write cycle, and binary jobs never use it.
// Beside its channel arrays each buffer has an export area that the SISO array writes
// lane by lane, without the crossbars, and that the read-back port returns as exp_data.
module wk_llr_mem
  import wk_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic              clk,
    input logic              rst_n,
          wk_llr_wr_if.mem   llr_wr,
          wk_siso_mem_if.mem smem,
          wk_mem_ctl_if.mem  mctl,
          wk_route_if.mem    route,
          wk_llr_rb_if.mem   llr_rb
);
  localparam int Depth = KMax / NumSiso / 2;
  localparam int PairWidth = $clog2(Depth);
  localparam int SelWidth = (NumSiso > 1) ? $clog2(NumSiso) : 1;
  localparam int SoftWidth = ExtWidth + 1;
  localparam int ChanWordWidth = NumSiso * LlrWidth;
  localparam int SoftWordWidth = NumSiso * SoftWidth;
  localparam int Ext11WordWidth = NumSiso * ExtWidth;
  localparam int ReadLaneWidth = SoftWidth + LlrWidth;
  localparam int NumBuffers = 2;
  localparam int NumStreams = 3;
  localparam int NumCopies = 2;
  localparam int StreamSys = 0;
  localparam logic [1:0] StreamPar1 = 2'd1;
  localparam logic [1:0] StreamPar2 = 2'd2;
  localparam logic [3:0] TailCount = 4'(NumTail);
  localparam int ExpWordWidth = 2 * ChanWordWidth;
  localparam int NumExpArrays = 2;
  localparam int ExpMain = 0;
  localparam int ExpPar2 = 1;

  // Soft lane: decision bit above the extrinsic
  typedef logic [NumSiso-1:0][LlrWidth-1:0] chan_word_t;
  typedef logic [NumSiso-1:0][SoftWidth-1:0] soft_word_t;
  typedef logic [NumSiso-1:0][SelWidth-1:0] lane_sel_t;
  typedef logic [ChanWordWidth-1:0] chan_bits_t;
  typedef logic [SoftWordWidth-1:0] soft_bits_t;
  typedef logic [NumSiso-1:0][ExtWidth-1:0] ext11_word_t;
  typedef logic [Ext11WordWidth-1:0] ext11_bits_t;

  // Export word: systematic and parity 1 of every segment at one offset
  typedef struct packed {
    chan_word_t par1;
    chan_word_t sys;
  } exp_word_t;
  typedef logic [ExpWordWidth-1:0] exp_bits_t;

  logic advance;
  logic rd_xfer;
  logic wr_xfer;
  logic [1:0] par_stream;
  logic code_db;

  assign advance = !route.stall;
  assign code_db = (mctl.code == CodeDoubleBinary);
  assign rd_xfer = smem.rd_valid && advance;
  assign wr_xfer = smem.wr_valid && advance;
  assign par_stream = mctl.interleaved ? StreamPar2 : StreamPar1;
  assign smem.stall = route.stall;

  // Read control stage
  logic a_valid;
  logic a_half2;
  logic a_split;
  logic [1:0] a_odd;
  logic [PairWidth-1:0] a_addr_second;
  lane_sel_t [1:0] a_sel;
  logic a_buf;
  logic a_copy;
  logic a_par2;
  logic a_apr_zero;
  logic a_db;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_half2 <= 1'b0;
    end else begin
      if (advance) begin
        a_valid <= rd_xfer;
      end
      a_half2 <= rd_xfer && route.rd_split;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_xfer) begin
      a_split <= route.rd_split;
      a_odd <= route.rd_odd;
      a_addr_second <= route.rd_addr[1];
      a_sel <= route.rd_sel;
      a_buf <= mctl.buf_sel;
      a_copy <= mctl.rd_copy;
      a_par2 <= mctl.interleaved;
      a_apr_zero <= mctl.apr_zero;
      a_db <= code_db;
    end
  end

  // Routed accesses per array parity
  logic [1:0][1:0] rd_count;
  logic [1:0] rd_en;
  logic [1:0][PairWidth-1:0] rd_addr;
  logic rd_buf;
  logic rd_copy;

  assign rd_buf  = a_half2 ? a_buf : mctl.buf_sel;
  assign rd_copy = a_half2 ? a_copy : mctl.rd_copy;

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      rd_count[parity] = '0;
      rd_addr[parity]  = route.rd_addr[0];
      if (a_half2) begin
        rd_count[parity] = 2'(a_odd[1] == parity[0]);
        rd_addr[parity]  = a_addr_second;
      end else if (rd_xfer) begin
        rd_count[parity] = 2'(route.rd_odd[0] == parity[0]) +
            2'(!route.rd_split && route.rd_odd[1] == parity[0]);
        if (route.rd_odd[0] != parity[0]) begin
          rd_addr[parity] = route.rd_addr[1];
        end
      end
      rd_en[parity] = (rd_count[parity] != '0);
    end
  end

  // Write control stage
  logic w_valid;
  logic w_second;
  logic w_split;
  logic [1:0] w_odd;
  logic [1:0][PairWidth-1:0] w_addr;
  logic w_copy;
  logic w_db;
  soft_word_t [1:0] w_word;
  ext11_word_t w_word11;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid  <= 1'b0;
      w_second <= 1'b0;
    end else begin
      w_valid  <= wr_xfer;
      w_second <= w_valid && w_split;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_xfer) begin
      w_split <= route.wr_split;
      w_odd   <= route.wr_odd;
      w_addr  <= route.wr_addr;
      w_copy  <= !mctl.rd_copy;
      w_db    <= code_db;
    end
  end

  // Write crossbars, lanes to segments
  for (genvar step = 0; step < 2; step++) begin : g_wr_xbar
    soft_word_t lanes_in;

    for (genvar lane = 0; lane < NumSiso; lane++) begin : g_lane
      assign lanes_in[lane] = {smem.wr_dec[lane][step], smem.wr_ext[lane][step]};
    end

    wk_xbar #(
        .Lanes(NumSiso),
        .Width(SoftWidth)
    ) u_xbar (
        .clk      (clk),
        .en       (wr_xfer),
        .sel      (route.wr_sel[step]),
        .in_lanes (lanes_in),
        .out_lanes(w_word[step])
    );
  end

  // Value-11 lanes on the even access's route
  wk_xbar #(
      .Lanes(NumSiso),
      .Width(ExtWidth)
  ) u_wr_xbar11 (
      .clk      (clk),
      .en       (wr_xfer && code_db),
      .sel      (route.wr_sel[0]),
      .in_lanes (smem.wr_ext11),
      .out_lanes(w_word11)
  );

  logic [1:0][1:0] wq_count;
  logic [1:0] wq_en;
  logic [1:0][PairWidth-1:0] wq_addr;
  soft_word_t [1:0] wq_data;

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      logic step;
      step = 1'b1;
      wq_count[parity] = '0;
      if (w_second) begin
        wq_count[parity] = 2'(w_odd[1] == parity[0]);
      end else if (w_valid) begin
        wq_count[parity] = 2'(w_odd[0] == parity[0]) + 2'(!w_split && w_odd[1] == parity[0]);
        step = (w_odd[0] != parity[0]);
      end
      wq_en[parity]   = (wq_count[parity] != '0);
      wq_addr[parity] = w_addr[step];
      wq_data[parity] = w_word[step];
    end
  end

  // Channel LLR arrays
  chan_word_t [NumBuffers-1:0][NumStreams-1:0][1:0] chan_rdata;
  logic [NumBuffers-1:0][NumStreams-1:0][1:0] chan_wr_req;
  logic [NumBuffers-1:0][NumStreams-1:0][1:0] chan_rd_req;
  logic [NumBuffers-1:0][NumStreams-1:0][1:0] chan_rb_req;

  for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : g_buf
    for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
      for (genvar parity = 0; parity < 2; parity++) begin : g_parity
        localparam logic BufferBit = 1'(buffer);
        localparam logic [1:0] StreamCode = 2'(stream);
        localparam logic ParityBit = parity[0];
        logic [PairWidth-1:0] addr;
        logic [PairWidth-1:0] core_addr;
        logic ram_en;
        chan_bits_t rdata;

        assign chan_rb_req[buffer][stream][parity] = llr_rb.valid &&
            llr_rb.buf_sel == BufferBit && llr_rb.stream == StreamCode &&
            llr_rb.odd == ParityBit;

        assign chan_wr_req[buffer][stream][parity] = llr_wr.valid &&
            llr_wr.buf_sel == BufferBit && llr_wr.stream == StreamCode &&
            llr_wr.odd == ParityBit;

        if (stream == StreamSys) begin : g_routed
          assign chan_rd_req[buffer][stream][parity] = rd_en[parity] && rd_buf == BufferBit;
          assign core_addr = chan_wr_req[buffer][stream][parity] ? llr_wr.pair : rd_addr[parity];
        end else begin : g_natural
          assign chan_rd_req[buffer][stream][parity] = rd_xfer &&
              mctl.buf_sel == BufferBit && par_stream == StreamCode;
          assign core_addr = chan_wr_req[buffer][stream][parity] ? llr_wr.pair : smem.rd_pair;
        end

        // The read-back only ever reads a buffer that no decode or load uses
        assign addr = (chan_rb_req[buffer][stream][parity] && !chan_wr_req[buffer][stream][parity]
            && !chan_rd_req[buffer][stream][parity]) ? llr_rb.pair : core_addr;
        assign ram_en = chan_wr_req[buffer][stream][parity] || chan_rd_req[buffer][stream][parity]
            || chan_rb_req[buffer][stream][parity];

        wk_ram_1p #(
            .Width(ChanWordWidth),
            .Depth(Depth)
        ) u_ram (
            .clk  (clk),
            .en   (ram_en),
            .we   (chan_wr_req[buffer][stream][parity]),
            .addr (addr),
            .wdata(chan_bits_t'(llr_wr.data)),
            .rdata(rdata)
        );

        assign chan_rdata[buffer][stream][parity] = chan_word_t'(rdata);
      end
    end
  end

  // Extrinsic and decision arrays
  soft_word_t [NumCopies-1:0][1:0] soft_rdata;
  logic [NumCopies-1:0][1:0] soft_rd_req;
  logic [NumCopies-1:0][1:0] soft_wr_req;
  logic [NumCopies-1:0][1:0] soft_pl_req;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : g_copy
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      localparam logic CopyBit = 1'(copy);
      logic [PairWidth-1:0] addr;
      soft_bits_t rdata;

      assign soft_rd_req[copy][parity] = rd_en[parity] && rd_copy == CopyBit;
      assign soft_wr_req[copy][parity] = wq_en[parity] && w_copy == CopyBit;
      assign soft_pl_req[copy][parity] = mctl.pl_valid && mctl.pl_copy == CopyBit;

      always_comb begin
        if (soft_wr_req[copy][parity]) begin
          addr = wq_addr[parity];
        end else if (soft_rd_req[copy][parity]) begin
          addr = rd_addr[parity];
        end else begin
          addr = mctl.pl_pair;
        end
      end

      wk_ram_1p #(
          .Width(SoftWordWidth),
          .Depth(Depth)
      ) u_ram (
          .clk(clk),
          .en(soft_wr_req[copy][parity] || soft_rd_req[copy][parity] || soft_pl_req[copy][parity]),
          .we(soft_wr_req[copy][parity]),
          .addr(addr),
          .wdata(soft_bits_t'(wq_data[parity])),
          .rdata(rdata)
      );

      assign soft_rdata[copy][parity] = soft_word_t'(rdata);
    end
  end

  // Value-11 arrays, one per copy: read with the first access of a double-binary step at
  // the even access's offset, written in the first cycle of a write
  ext11_word_t [NumCopies-1:0] ext11_rdata;
  logic [NumCopies-1:0] ext11_rd_req;
  logic [NumCopies-1:0] ext11_wr_req;

  for (genvar copy = 0; copy < NumCopies; copy++) begin : g_copy11
    localparam logic CopyBit = 1'(copy);
    ext11_bits_t rdata;

    assign ext11_rd_req[copy] = rd_xfer && code_db && mctl.rd_copy == CopyBit;
    assign ext11_wr_req[copy] = w_valid && w_db && w_copy == CopyBit;

    wk_ram_1p #(
        .Width(Ext11WordWidth),
        .Depth(Depth)
    ) u_ram (
        .clk  (clk),
        .en   (ext11_wr_req[copy] || ext11_rd_req[copy]),
        .we   (ext11_wr_req[copy]),
        .addr (ext11_wr_req[copy] ? w_addr[0] : route.rd_addr[0]),
        .wdata(ext11_bits_t'(w_word11)),
        .rdata(rdata)
    );

    assign ext11_rdata[copy] = ext11_word_t'(rdata);
  end

  // Step words, the first word of a split step is parked
  chan_word_t [1:0] sys_word;
  chan_word_t [1:0] par_word;
  soft_word_t [1:0] soft_word;
  chan_word_t hold_sys;
  soft_word_t hold_soft;

  for (genvar parity = 0; parity < 2; parity++) begin : g_rdata
    assign sys_word[parity] = chan_rdata[a_buf][StreamSys][parity];
    assign par_word[parity]  = a_par2 ? chan_rdata[a_buf][StreamPar2][parity] :
        chan_rdata[a_buf][StreamPar1][parity];
    assign soft_word[parity] = soft_rdata[a_copy][parity];
  end

  always_ff @(posedge clk) begin
    if (a_half2) begin
      hold_sys  <= sys_word[a_odd[0]];
      hold_soft <= soft_word[a_odd[0]];
    end
  end

  logic b_valid;
  chan_word_t [1:0] b_sys;
  chan_word_t [1:0] b_par;
  soft_word_t [1:0] b_soft;
  ext11_word_t b_ext11;
  lane_sel_t [1:0] b_sel;
  logic b_apr_zero;
  logic b_db;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (advance) begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && a_valid) begin
      b_sys[0] <= a_split ? hold_sys : sys_word[a_odd[0]];
      b_sys[1] <= sys_word[a_odd[1]];
      b_soft[0] <= a_split ? hold_soft : soft_word[a_odd[0]];
      b_soft[1] <= soft_word[a_odd[1]];
      b_ext11 <= ext11_rdata[a_copy];
      b_par <= par_word;
      b_sel <= a_sel;
      b_apr_zero <= a_apr_zero;
      b_db <= a_db;
    end
  end

  // Read crossbars, segments to lanes
  logic c_valid;
  logic c_apr_zero;
  logic c_db;
  chan_word_t [1:0] c_par;
  logic [1:0][NumSiso-1:0][ReadLaneWidth-1:0] c_lanes;
  ext11_word_t c_ext11;

  for (genvar step = 0; step < 2; step++) begin : g_rd_xbar
    logic [NumSiso-1:0][ReadLaneWidth-1:0] lanes_in;

    for (genvar segment = 0; segment < NumSiso; segment++) begin : g_segment
      assign lanes_in[segment] = {b_soft[step][segment], b_sys[step][segment]};
    end

    wk_xbar #(
        .Lanes(NumSiso),
        .Width(ReadLaneWidth)
    ) u_xbar (
        .clk      (clk),
        .en       (advance && b_valid),
        .sel      (b_sel[step]),
        .in_lanes (lanes_in),
        .out_lanes(c_lanes[step])
    );
  end

  wk_xbar #(
      .Lanes(NumSiso),
      .Width(ExtWidth)
  ) u_rd_xbar11 (
      .clk      (clk),
      .en       (advance && b_valid && b_db),
      .sel      (b_sel[0]),
      .in_lanes (b_ext11),
      .out_lanes(c_ext11)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else if (advance) begin
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && b_valid) begin
      c_par <= b_par;
      c_apr_zero <= b_apr_zero;
      c_db <= b_db;
    end
  end

  // Output stage
  logic d_valid;
  logic [NumSiso-1:0][1:0][LlrWidth-1:0] d_sys;
  logic [NumSiso-1:0][1:0][LlrWidth-1:0] d_par;
  logic [NumSiso-1:0][1:0][ExtWidth-1:0] d_apr;
  logic [NumSiso-1:0][ExtWidth-1:0] d_apr11;
  logic [NumSiso-1:0][1:0] d_oth;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else if (advance) begin
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && c_valid) begin
      for (int lane = 0; lane < NumSiso; lane++) begin
        d_apr11[lane] <= (c_apr_zero || !c_db) ? '0 : c_ext11[lane];
        for (int step = 0; step < 2; step++) begin
          d_sys[lane][step] <= c_lanes[step][lane][LlrWidth-1:0];
          d_par[lane][step] <= c_par[step][lane];
          d_apr[lane][step] <= c_apr_zero ? '0 : c_lanes[step][lane][LlrWidth+:ExtWidth];
          d_oth[lane][step] <= c_lanes[step][lane][ReadLaneWidth-1];
        end
      end
    end
  end

  assign smem.rd_data_valid = d_valid;
  assign smem.rd_sys = d_sys;
  assign smem.rd_par = d_par;
  assign smem.rd_apr = d_apr;
  assign smem.rd_apr11 = d_apr11;
  assign smem.rd_oth = d_oth;

  // Plane read port
  logic pl_read;
  logic pl_copy;
  logic pl_valid;
  logic [NumSiso-1:0][1:0] pl_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pl_read  <= 1'b0;
      pl_valid <= 1'b0;
    end else begin
      pl_read  <= mctl.pl_valid;
      pl_valid <= pl_read;
    end
  end

  always_ff @(posedge clk) begin
    if (mctl.pl_valid) begin
      pl_copy <= mctl.pl_copy;
    end
    if (pl_read) begin
      for (int lane = 0; lane < NumSiso; lane++) begin
        for (int parity = 0; parity < 2; parity++) begin
          pl_data[lane][parity] <= soft_rdata[pl_copy][parity][lane][SoftWidth-1];
        end
      end
    end
  end

  assign mctl.pl_data_valid = pl_valid;
  assign mctl.pl_data = pl_data;

  // Tail LLRs
  logic [NumBuffers-1:0][NumTail-1:0][LlrWidth-1:0] tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail <= '0;
    end else if (llr_wr.tail_valid && llr_wr.tail_index < TailCount) begin
      tail[llr_wr.buf_sel][llr_wr.tail_index] <= llr_wr.tail_data;
    end
  end

  assign smem.tail_llr = tail[mctl.buf_sel];

  // Export write stage
  logic exp_xfer;
  logic e_valid;
  logic e_parity2;
  logic e_buf;
  logic [PairWidth-1:0] e_pair;
  chan_word_t [1:0] e_sys;
  chan_word_t [1:0] e_par;

  assign exp_xfer = smem.exp_valid && advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e_valid <= 1'b0;
    end else begin
      e_valid <= exp_xfer;
    end
  end

  always_ff @(posedge clk) begin
    if (exp_xfer) begin
      e_parity2 <= smem.exp_parity2;
      e_buf <= mctl.buf_sel;
      e_pair <= smem.exp_pair;
      for (int lane = 0; lane < NumSiso; lane++) begin
        for (int parity = 0; parity < 2; parity++) begin
          e_sys[parity][lane] <= smem.exp_sys[lane][parity];
          e_par[parity][lane] <= smem.exp_par[lane][parity];
        end
      end
    end
  end

  // Export arrays: the systematic and parity-1 word, and parity 2
  exp_word_t [NumBuffers-1:0][1:0] exp_rdata;
  chan_word_t [NumBuffers-1:0][1:0] exp_par2_rdata;
  logic [NumBuffers-1:0][NumExpArrays-1:0][1:0] exp_wr_req;
  logic [NumBuffers-1:0][NumExpArrays-1:0][1:0] exp_rb_req;
  logic rb_exp_main;

  assign rb_exp_main = (llr_rb.stream == 2'(StreamSys)) || (llr_rb.stream == StreamPar1);

  for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : g_exp_buf
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      localparam logic BufferBit = 1'(buffer);
      localparam logic ParityBit = parity[0];
      logic rb_hit;
      exp_bits_t rdata;
      chan_bits_t par2_rdata;

      assign rb_hit = llr_rb.valid && llr_rb.buf_sel == BufferBit && llr_rb.odd == ParityBit;

      assign exp_wr_req[buffer][ExpMain][parity] = e_valid && !e_parity2 && e_buf == BufferBit;
      assign exp_wr_req[buffer][ExpPar2][parity] = e_valid && e_parity2 && e_buf == BufferBit;
      assign exp_rb_req[buffer][ExpMain][parity] = rb_hit && rb_exp_main;
      assign exp_rb_req[buffer][ExpPar2][parity] = rb_hit && llr_rb.stream == StreamPar2;

      wk_ram_1p #(
          .Width(ExpWordWidth),
          .Depth(Depth)
      ) u_ram_main (
          .clk  (clk),
          .en   (exp_wr_req[buffer][ExpMain][parity] || exp_rb_req[buffer][ExpMain][parity]),
          .we   (exp_wr_req[buffer][ExpMain][parity]),
          .addr (exp_wr_req[buffer][ExpMain][parity] ? e_pair : llr_rb.pair),
          .wdata(exp_bits_t'({e_par[parity], e_sys[parity]})),
          .rdata(rdata)
      );

      wk_ram_1p #(
          .Width(ChanWordWidth),
          .Depth(Depth)
      ) u_ram_par2 (
          .clk  (clk),
          .en   (exp_wr_req[buffer][ExpPar2][parity] || exp_rb_req[buffer][ExpPar2][parity]),
          .we   (exp_wr_req[buffer][ExpPar2][parity]),
          .addr (exp_wr_req[buffer][ExpPar2][parity] ? e_pair : llr_rb.pair),
          .wdata(chan_bits_t'(e_par[parity])),
          .rdata(par2_rdata)
      );

      assign exp_rdata[buffer][parity] = exp_word_t'(rdata);
      assign exp_par2_rdata[buffer][parity] = chan_word_t'(par2_rdata);
    end
  end

  // Read-back port, two cycles from request to data
  logic rb_read;
  logic rb_buf;
  logic [1:0] rb_stream;
  logic rb_odd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb_read <= 1'b0;
      llr_rb.data_valid <= 1'b0;
    end else begin
      rb_read <= llr_rb.valid;
      llr_rb.data_valid <= rb_read;
    end
  end

  always_ff @(posedge clk) begin
    if (llr_rb.valid) begin
      rb_buf <= llr_rb.buf_sel;
      rb_stream <= llr_rb.stream;
      rb_odd <= llr_rb.odd;
    end
    if (rb_read) begin
      llr_rb.data <= chan_rdata[rb_buf][StreamSys][rb_odd];
      for (int stream = 1; stream < NumStreams; stream++) begin
        if (rb_stream == 2'(stream)) llr_rb.data <= chan_rdata[rb_buf][stream][rb_odd];
      end

      if (rb_stream == StreamPar2) begin
        llr_rb.exp_data <= exp_par2_rdata[rb_buf][rb_odd];
      end else if (rb_stream == StreamPar1) begin
        llr_rb.exp_data <= exp_rdata[rb_buf][rb_odd].par1;
      end else begin
        llr_rb.exp_data <= exp_rdata[rb_buf][rb_odd].sys;
      end
    end
  end

  assign llr_rb.tail = tail[llr_rb.buf_sel];
endmodule

// Record read of a combining load. We fetch the header and the Ncb LLR bytes of the job's
// code in one request, check the header with its CODE flag on the first beat and then pass
// the beats through to rate recovery, while the CRC-32 runs over a copy of each beat eight
// bytes per cycle. A refused header aborts the request at once.
module wk_sb_read
  import wk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [AddrWidth-1:0] base,
    input logic [         31:0] stride,

    wk_sb_if.sb         sb,
    wk_dma_rd_if.client rec_rd
);
  localparam int CrcWidth = 32;
  localparam int WordWidth = 64;
  localparam int CarryWidth = 32;
  localparam int HeaderWords = 3;
  localparam int EntryWidth = AxiDataWidth + BeatCountWidth;

  typedef enum logic [2:0] {
    ReadIdle,
    ReadAddr,
    ReadReq,
    ReadHeader,
    ReadPayload,
    ReadFinish
  } rd_state_e;

  rd_state_e state;

  // Job fields
  logic [PidWidth-1:0] job_pid;
  logic [KWidth-1:0] job_k;
  logic [1:0] job_flags;  // FLAGS bits 1:0 the record must hold: CODE, NDI
  logic [SeqWidth-1:0] job_seq;
  logic addr_valid;
  logic [AddrWidth-1:0] rec_addr;

  // Header fields of the first beat
  logic [31:0] hdr_magic;
  logic [PidWidth-1:0] hdr_pid;
  logic [1:0] hdr_flags;
  logic [15:0] hdr_k;
  logic [SeqWidth-1:0] hdr_seq;
  logic [CrcWidth-1:0] hdr_crc;
  logic hdr_match;
  logic [CrcWidth-1:0] stored_crc;
  logic beat_take;
  logic header_take;
  logic payload_take;

  // CRC side
  logic fifo_push;
  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic [EntryWidth-1:0] fifo_entry;
  logic [AxiDataWidth-1:0] crc_beat;
  logic [BeatCountWidth-1:0] crc_count;
  logic crc_header;
  logic [1:0] crc_word;
  logic [1:0] crc_last_word;
  logic [CarryWidth-1:0] carry;
  logic [AxiDataWidth+CarryWidth-1:0] crc_stream;
  logic [WordWidth-1:0] crc_data;
  logic [CrcWidth-1:0] crc_state;
  logic [CrcWidth-1:0] crc_next;
  logic crc_header_pending;
  logic carry_full;
  logic [CrcWidth-1:0] crc_tail_next;
  logic [AxiDataWidth-1:0] header_beat;

  wk_sb_addr u_addr (
      .clk   (clk),
      .rst_n (rst_n),
      .start (sb.rd_start && state == ReadIdle),
      .pid   (sb.rd_pid),
      .base  (base),
      .stride(stride),
      .valid (addr_valid),
      .addr  (rec_addr)
  );

  always_ff @(posedge clk) begin
    if (sb.rd_start && state == ReadIdle) begin
      job_pid <= sb.rd_pid;
      job_k   <= sb.rd_k;
      job_flags <= {sb.rd_code, sb.rd_ndi};
      job_seq <= sb.rd_seq;
    end
  end

  // Header check on the first beat
  assign hdr_magic = rec_rd.dat_data[31:0];
  assign hdr_pid = rec_rd.dat_data[39:32];
  assign hdr_flags = rec_rd.dat_data[41:40];
  assign hdr_k = rec_rd.dat_data[63:48];
  assign hdr_seq = rec_rd.dat_data[79:64];
  assign hdr_crc = rec_rd.dat_data[AxiDataWidth-1-:CrcWidth];
  assign hdr_match = (hdr_magic == SbMagic) && (hdr_pid == job_pid) && (hdr_flags == job_flags)
      && (hdr_k == 16'(job_k)) && (hdr_seq == job_seq);

  assign beat_take = rec_rd.dat_valid && rec_rd.dat_ready;
  assign header_take = beat_take && (state == ReadHeader);
  assign payload_take = beat_take && (state == ReadPayload);

  // Beats pass straight through while the CRC queue has room for a copy
  assign rec_rd.dat_ready = (state == ReadHeader) ||
      ((state == ReadPayload) && sb.rd_ready && fifo_ready);
  assign sb.rd_valid = state == ReadPayload && rec_rd.dat_valid && !rec_rd.dat_error && fifo_ready;
  assign sb.rd_data = rec_rd.dat_data;
  assign sb.rd_count = rec_rd.dat_count;

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ReadIdle;
      rec_rd.req_valid <= 1'b0;
      rec_rd.abort <= 1'b0;
      sb.hdr_valid <= 1'b0;
      sb.hdr_ok <= 1'b0;
      sb.rd_done <= 1'b0;
      sb.rd_error <= 1'b0;
      sb.rd_crc_ok <= 1'b0;
    end else begin
      rec_rd.abort <= 1'b0;
      sb.hdr_valid <= 1'b0;
      sb.rd_done   <= 1'b0;
      case (state)
        ReadIdle: begin
          if (sb.rd_start) begin
            state <= ReadAddr;
          end
        end
        ReadAddr: begin
          if (sb.rd_abort) begin
            state <= ReadIdle;
          end else if (addr_valid) begin
            rec_rd.req_valid <= 1'b1;
            state <= ReadReq;
          end
        end
        ReadReq: begin
          // An abort withdraws a request that the client has not taken
          if (rec_rd.req_ready) begin
            rec_rd.req_valid <= 1'b0;
            if (sb.rd_abort) begin
              rec_rd.abort <= 1'b1;
              state <= ReadIdle;
            end else begin
              state <= ReadHeader;
            end
          end else if (sb.rd_abort) begin
            rec_rd.req_valid <= 1'b0;
            state <= ReadIdle;
          end
        end
        ReadHeader: begin
          if (sb.rd_abort) begin
            rec_rd.abort <= 1'b1;
            state <= ReadIdle;
          end else if (header_take) begin
            if (rec_rd.dat_error) begin
              sb.rd_done <= 1'b1;
              sb.rd_error <= 1'b1;
              state <= ReadIdle;
            end else begin
              sb.hdr_valid <= 1'b1;
              sb.hdr_ok <= hdr_match;
              if (hdr_match) begin
                state <= ReadPayload;
              end else begin
                rec_rd.abort <= 1'b1;
                state <= ReadIdle;
              end
            end
          end
        end
        ReadPayload: begin
          if (sb.rd_abort) begin
            rec_rd.abort <= 1'b1;
            state <= ReadIdle;
          end else if (payload_take && rec_rd.dat_error) begin
            sb.rd_done <= 1'b1;
            sb.rd_error <= 1'b1;
            state <= ReadIdle;
          end else if (payload_take && rec_rd.dat_last) begin
            state <= ReadFinish;
          end
        end
        ReadFinish: begin
          if (sb.rd_abort) begin
            state <= ReadIdle;
          end else if (!fifo_valid && !crc_header_pending && !carry_full) begin
            sb.rd_done <= 1'b1;
            sb.rd_error <= 1'b0;
            sb.rd_crc_ok <= (~crc_state == stored_crc);
            state <= ReadIdle;
          end
        end
        default: state <= ReadIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ReadAddr && addr_valid) begin
      rec_rd.req_addr <= rec_addr;
      rec_rd.req_len <= XferLenWidth'(SbHeaderBytes) + XferLenWidth'(job_k)
          + XferLenWidth'({job_k, 1'b0}) + (job_flags[1] ? '0 : XferLenWidth'(NumTail));
    end
  end

  // The header is hashed before the first payload beat reaches the queue
  always_ff @(posedge clk) begin
    if (header_take && !rec_rd.dat_error) begin
      header_beat <= rec_rd.dat_data;
      stored_crc  <= hdr_crc;
    end
  end

  assign fifo_push = payload_take && !rec_rd.dat_error;
  assign fifo_pop  = fifo_valid && !crc_header_pending && (crc_word == crc_last_word);

  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .Width(EntryWidth),
      .Depth(2)
  ) u_crc_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (state == ReadIdle),
      .push_valid(fifo_push),
      .push_ready(fifo_ready),
      .push_data ({rec_rd.dat_data, rec_rd.dat_count}),
      .pop_valid (fifo_valid),
      .pop_ready (fifo_pop),
      .pop_data  (fifo_entry),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign crc_beat = fifo_entry[EntryWidth-1-:AxiDataWidth];
  assign crc_count = fifo_entry[BeatCountWidth-1:0];

  // Payload beats follow the 28 hashed header bytes, so the stream runs four bytes
  // behind the beat and each word takes the carry of the beat before
  assign crc_stream = {crc_beat, carry};
  assign crc_last_word = 2'((crc_count + BeatCountWidth'(4)) >> 3) - 2'd1;
  assign crc_header = crc_header_pending;
  assign crc_data = crc_header ? header_beat[WordWidth*crc_word+:WordWidth] :
      crc_stream[WordWidth*crc_word+:WordWidth];

  wk_sb_crc u_crc (
      .state(crc_state),
      .data (crc_data),
      .next (crc_next)
  );

  // A beat of a multiple of eight bytes leaves four in the carry for the next one. After
  // the last beat (Ncb = 3K) they take one four-byte step of their own.
  wk_sb_crc #(
      .DataWidth(CarryWidth)
  ) u_crc_tail (
      .state(crc_state),
      .data (carry),
      .next (crc_tail_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || state == ReadIdle) begin
      crc_header_pending <= 1'b0;
      crc_word <= '0;
      crc_state <= '1;
      carry_full <= 1'b0;
    end else if (header_take && !rec_rd.dat_error && hdr_match) begin
      crc_header_pending <= 1'b1;
      crc_word <= '0;
      crc_state <= '1;
    end else if (crc_header_pending) begin
      crc_state <= crc_next;
      if (crc_word == 2'(HeaderWords - 1)) begin
        crc_header_pending <= 1'b0;
        crc_word <= '0;
      end else begin
        crc_word <= crc_word + 1'b1;
      end
    end else if (fifo_valid) begin
      crc_state <= crc_next;
      crc_word  <= fifo_pop ? '0 : crc_word + 1'b1;
      if (fifo_pop) begin
        carry_full <= (crc_count[2:0] == 3'd0);
      end
    end else if (state == ReadFinish && carry_full) begin
      crc_state  <= crc_tail_next;
      carry_full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (crc_header_pending && crc_word == 2'(HeaderWords - 1)) begin
      carry <= header_beat[WordWidth*HeaderWords+:CarryWidth];
    end else if (fifo_pop) begin
      carry <= crc_beat[AxiDataWidth-1-:CarryWidth];
    end
  end

  // Status towards rate recovery
  assign sb.rd_busy = (state != ReadIdle);
  assign sb.rd_pending = (state == ReadHeader || state == ReadPayload) && rec_rd.axi_pending;
  assign sb.rd_beat = rec_rd.axi_beat;
  assign sb.rd_refused = rec_rd.req_valid && !rec_rd.req_ready && !rec_rd.busy;
endmodule

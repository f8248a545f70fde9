// Payload load of one encode job. The payload bytes stream in from the read
// client and are taken one per clock. Each byte updates the CRC-24 and runs
// encoder 1 for eight binary steps or four couples, and its bits and parity go
// to the job's stores. The three CRC bytes follow the same path. A binary
// encoder 1 then runs its tail, and a double-binary one, which started in state
// 0, reports the circulation state of its end state for rate matching.
module wk_enc_load
  import wk_pkg::*;
  import wk_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  start,
    input logic                  start_slot,
    input code_e                 start_code,
    input logic  [   KWidth-1:0] start_k,
    input logic  [AddrWidth-1:0] start_addr,
    input logic                  stop,

    output logic                     busy,
    output logic                     slot,
    output logic                     done,
    output logic                     done_error,
    output logic [ TailHalfBits-1:0] tail,
    output logic [RscStateWidth-1:0] circ,
    output logic                     waiting,

    wk_dma_rd_if.client pay_rd,

    output logic                    store_we,
    output logic [ByteRowWidth-1:0] store_index,
    output logic                    store_last_row,
    output logic [       Lanes-1:0] store_bits,
    output logic [       Lanes-1:0] store_parity
);
  localparam int BeatLeftWidth = BeatCountWidth;
  localparam int CrcStepWidth = 2;
  localparam logic [CrcStepWidth-1:0] LastCrcStep = CrcStepWidth'(CrcBytes - 1);

  typedef enum logic [1:0] {
    LoadIdle,
    LoadPayload,
    LoadCrc,
    LoadTail
  } load_state_e;

  load_state_e state;
  code_e code;
  logic [Mod7Width-1:0] couples_mod7;
  logic [ByteRowWidth-1:0] last_payload;
  logic [ByteRowWidth-1:0] byte_index;
  logic [CrcStepWidth-1:0] crc_step;
  logic [CrcBits-1:0] crc;
  logic [RscStateWidth-1:0] rsc_state;
  rsc_out_t rsc;

  logic rd_open;
  logic beat_valid;
  logic [BeatBits-1:0] beat_data;
  logic [BeatLeftWidth-1:0] beat_left;

  logic req_fire;
  logic dat_fire;
  logic stop_now;
  logic payload_take;
  logic crc_take;
  logic [Lanes-1:0] bits;
  logic [7:0] payload_byte;

  assign req_fire = pay_rd.req_valid && pay_rd.req_ready;
  assign dat_fire = pay_rd.dat_valid && pay_rd.dat_ready;

  // A stop withdraws a request that the idle client refuses, because the client then has both
  // AXI IDs retired and would hold the engine until a late response frees one
  assign stop_now = busy && stop;

  assign pay_rd.dat_ready = busy && rd_open && (state == LoadPayload)
      && (!beat_valid || (beat_left == BeatLeftWidth'(1)));

  // Byte of this clock, first block bit in bit 0
  assign payload_byte = beat_data[7:0];
  assign payload_take = busy && (state == LoadPayload) && beat_valid;
  assign crc_take = busy && (state == LoadCrc);

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      bits[i] = crc_take ? crc[CrcBits-1-i] : payload_byte[7-i];
    end
  end

  assign rsc = (code == CodeDoubleBinary) ? db_steps(rsc_state, bits) : rsc_steps(rsc_state, bits);

  assign store_we = payload_take || crc_take;
  assign store_index = byte_index;
  assign store_last_row = crc_take || (byte_index == last_payload);
  assign store_bits = bits;
  assign store_parity = rsc.parity;

  // Job sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= LoadIdle;
      busy <= 1'b0;
      slot <= 1'b0;
      done <= 1'b0;
      done_error <= 1'b0;
      pay_rd.req_valid <= 1'b0;
      pay_rd.abort <= 1'b0;
      rd_open <= 1'b0;
      beat_valid <= 1'b0;
      beat_left <= '0;
      byte_index <= '0;
      crc_step <= '0;
      crc <= CrcInit;
      rsc_state <= '0;
      tail <= '0;
      circ <= '0;
    end else begin
      done <= 1'b0;
      done_error <= 1'b0;
      pay_rd.abort <= 1'b0;

      if (req_fire) begin
        pay_rd.req_valid <= 1'b0;
        rd_open <= 1'b1;
      end

      if (start) begin
        state <= LoadPayload;
        busy <= 1'b1;
        slot <= start_slot;
        pay_rd.req_valid <= 1'b1;
        beat_valid <= 1'b0;
        byte_index <= '0;
        crc_step <= '0;
        crc <= CrcInit;
        rsc_state <= '0;
      end else if (stop_now) begin
        // The stream is cut only while it still owes beats
        state <= LoadIdle;
        busy <= 1'b0;
        beat_valid <= 1'b0;
        rd_open <= 1'b0;
        pay_rd.req_valid <= 1'b0;
        pay_rd.abort <= (rd_open || req_fire) && !(dat_fire && pay_rd.dat_last);
      end else if (busy) begin
        if (dat_fire) begin
          if (pay_rd.dat_last) begin
            rd_open <= 1'b0;
          end
          beat_valid <= !pay_rd.dat_error;
          beat_data  <= pay_rd.dat_data;
          beat_left  <= pay_rd.dat_count;
        end else if (payload_take) begin
          beat_valid <= (beat_left != BeatLeftWidth'(1));
          beat_data  <= beat_data >> 8;
          beat_left  <= beat_left - 1'b1;
        end

        if (payload_take || crc_take) begin
          rsc_state  <= rsc.state;
          byte_index <= byte_index + 1'b1;
        end

        case (state)
          LoadPayload: begin
            if (dat_fire && pay_rd.dat_error) begin
              state <= LoadIdle;
              busy <= 1'b0;
              done <= 1'b1;
              done_error <= 1'b1;
            end else if (payload_take) begin
              crc <= crc24_byte(crc, bits);
              if (byte_index == last_payload) begin
                state <= LoadCrc;
              end
            end
          end
          LoadCrc: begin
            crc <= {crc[CrcBits-9:0], 8'h00};
            crc_step <= crc_step + 1'b1;
            if (crc_step == LastCrcStep) begin
              state <= LoadTail;
            end
          end
          LoadTail: begin
            state <= LoadIdle;
            busy  <= 1'b0;
            done  <= 1'b1;
            tail  <= rsc_tail(rsc_state);
            circ  <= (code == CodeDoubleBinary) ? circulation_state(couples_mod7, rsc_state) : '0;
          end
          default: begin
            state <= LoadIdle;
          end
        endcase
      end
    end
  end

  // Request of the job
  always_ff @(posedge clk) begin
    if (start) begin
      pay_rd.req_addr <= start_addr;
      code <= start_code;
      couples_mod7 <= mod7(Mod7InWidth'(start_k >> 1));
      pay_rd.req_len <= XferLenWidth'(start_k >> 3) - XferLenWidth'(CrcBytes);
      last_payload <= ByteRowWidth'((start_k >> 3) - KWidth'(CrcBytes + 1));
    end
  end

  // Watchdog view: own request refused, or bursts out and no beat arriving
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else begin
      waiting <= busy && !stop && !pay_rd.axi_beat
          && ((pay_rd.req_valid && !pay_rd.req_ready) || (rd_open && pay_rd.axi_pending));
    end
  end
endmodule

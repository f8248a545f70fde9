// Encoder 2 reads the block in interleaved order, eight bits per clock. Lane t
// of read j fetches pi(8j+t), and since pi(8j+t) mod 8 = pi(t) mod 8 for every
// j, each lane keeps one bank for the whole job. Eight setup clocks compute
// pi(0) to pi(7) and 8P mod K, after which every lane address steps by 8P mod K.
// A double-binary read takes the four couples pi(4j) to pi(4j+3), lanes 2r and
// 2r+1 holding the bits 2pi(4j+r) and 2pi(4j+r)+1 in the order of the A/B swap.
// These bit addresses also step by 8P mod K, because 8P mod 2N = 2(4P mod N).
module wk_enc_perm
  import wk_pkg::*;
  import wk_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   start,
    input logic                   start_slot,
    input code_e                  start_code,
    input logic      [KWidth-1:0] start_k,
    input il_entry_t              start_entry,
    input logic                   stop,

    output logic                     busy,
    output logic                     slot,
    output logic                     done,
    output logic [ TailHalfBits-1:0] tail,
    output logic [RscStateWidth-1:0] circ,

    output logic                                      store_re,
    output logic [       Lanes-1:0][ByteRowWidth-1:0] store_addr,
    input  logic [       Lanes-1:0]                   store_bits,
    output logic                                      store_we,
    output logic [ByteRowWidth-1:0]                   store_index,
    output logic                                      store_last_row,
    output logic [       Lanes-1:0]                   store_parity
);
  localparam int SumWidth = KWidth + 1;
  localparam int StepsWidth = LaneWidth;
  localparam logic [StepsWidth-1:0] LastSetup = StepsWidth'(Lanes - 1);
  localparam int DoublingSteps = 3;

  typedef enum logic [1:0] {
    PermIdle,
    PermSetup,
    PermRun,
    PermFlush
  } perm_state_e;

  perm_state_e state;
  code_e code;
  logic [Mod7Width-1:0] couples_mod7;
  logic [KWidth-1:0] k;
  il_entry_t entry;
  logic [StepsWidth-1:0] setup_step;
  logic [KWidth-1:0] base;
  logic [KWidth-1:0] stride;
  logic [Lanes-1:0][KWidth-1:0] lane_addr;
  logic [Lanes-1:0][LaneWidth-1:0] lane_bank;
  logic [Lanes-1:0][LaneWidth-1:0] bank_lane;
  logic [ByteRowWidth-1:0] read_index;
  logic [ByteRowWidth-1:0] last_index;
  logic [ByteRowWidth-1:0] last_row_index;

  // Read pipeline: RAM data, then lanes
  logic read_valid;
  logic read_last;
  logic read_last_row;
  logic [ByteRowWidth-1:0] read_step;
  logic lane_valid;
  logic lane_last;
  logic lane_last_row;
  logic [ByteRowWidth-1:0] lane_step;
  logic [Lanes-1:0] lane_bits;
  logic [RscStateWidth-1:0] rsc_state;
  rsc_out_t rsc;

  logic [KWidth-1:0] setup_p;
  logic [KWidth-1:0] setup_q;
  logic setup_swap;
  logic setup_advance;
  logic [KWidth-1:0] base_next;
  logic [KWidth-1:0] pi_setup;
  logic [KWidth-1:0] stride_double;
  logic issue;

  // Sum of two values below K, reduced modulo K
  function automatic logic [KWidth-1:0] add_mod(
      input logic [KWidth-1:0] x, input logic [KWidth-1:0] y, input logic [KWidth-1:0] modulus);
    logic [SumWidth-1:0] sum;
    logic [SumWidth-1:0] reduced;
    sum = SumWidth'(x) + SumWidth'(y);
    reduced = sum - SumWidth'(modulus);
    return reduced[SumWidth-1] ? KWidth'(sum) : KWidth'(reduced);
  endfunction

  // Set-up lane t takes couple t/2 of a double-binary job, at bit addresses 2P and 2Q modulo K,
  // and its B first when that couple is odd
  always_comb begin
    if (code == CodeDoubleBinary) begin
      setup_p = {entry.p, 1'b0};
      setup_q = {entry.q[setup_step[2:1]], 1'b0};
      setup_swap = setup_step[0] ^ setup_step[1];
      setup_advance = setup_step[0];
    end else begin
      setup_p = KWidth'(entry.p);
      setup_q = KWidth'(entry.q[setup_step[1:0]]);
      setup_swap = 1'b0;
      setup_advance = 1'b1;
    end
  end

  assign base_next = add_mod(base, setup_p, k);
  assign pi_setup = add_mod(base, setup_q, k) | KWidth'(setup_swap);
  assign stride_double = add_mod(stride, stride, k);

  assign issue = busy && (state == PermRun);

  // Bank addresses of one read
  assign store_re = issue;
  always_comb begin
    for (int b = 0; b < Lanes; b++) begin
      store_addr[b] = ByteRowWidth'(lane_addr[bank_lane[b]] >> LaneWidth);
    end
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PermIdle;
      busy <= 1'b0;
      slot <= 1'b0;
      done <= 1'b0;
      setup_step <= '0;
      read_index <= '0;
      read_valid <= 1'b0;
      lane_valid <= 1'b0;
      tail <= '0;
      circ <= '0;
    end else begin
      done <= 1'b0;
      read_valid <= issue;
      lane_valid <= read_valid && busy && !stop;

      if (start) begin
        state <= PermSetup;
        busy <= 1'b1;
        slot <= start_slot;
        setup_step <= '0;
        read_index <= '0;
        read_valid <= 1'b0;
        lane_valid <= 1'b0;
      end else if (busy && stop) begin
        state <= PermIdle;
        busy <= 1'b0;
        read_valid <= 1'b0;
        lane_valid <= 1'b0;
      end else begin
        case (state)
          PermSetup: begin
            setup_step <= setup_step + 1'b1;
            if (setup_step == LastSetup) begin
              state <= PermRun;
            end
          end
          PermRun: begin
            read_index <= read_index + 1'b1;
            if (read_index == last_index) begin
              state <= PermFlush;
            end
          end
          PermFlush: begin
            if (lane_valid && lane_last) begin
              state <= PermIdle;
              busy  <= 1'b0;
              done  <= 1'b1;
              tail  <= rsc_tail(rsc.state);
              circ  <= (code == CodeDoubleBinary) ? circulation_state(couples_mod7, rsc.state) : '0;
            end
          end
          default: begin
            state <= PermIdle;
          end
        endcase
      end
    end
  end

  // Job set-up and lane addresses
  always_ff @(posedge clk) begin
    if (start) begin
      k <= start_k;
      code <= start_code;
      couples_mod7 <= mod7(Mod7InWidth'(start_k >> 1));
      entry <= start_entry;
      base <= '0;
      stride <= KWidth'(start_entry.p);
      last_index <= ByteRowWidth'((start_k >> 3) - 1'b1);
      last_row_index <= ByteRowWidth'((start_k >> 3) - KWidth'(WordsPerRow));
    end else if (state == PermSetup) begin
      if (setup_advance) begin
        base <= base_next;
      end
      lane_addr[setup_step] <= pi_setup;
      lane_bank[setup_step] <= pi_setup[LaneWidth-1:0];
      bank_lane[pi_setup[LaneWidth-1:0]] <= setup_step;
      if (setup_step < StepsWidth'(DoublingSteps)) begin
        stride <= stride_double;
      end
    end else if (issue) begin
      for (int t = 0; t < Lanes; t++) begin
        lane_addr[t] <= add_mod(lane_addr[t], stride, k);
      end
    end
  end

  // Data pipeline
  always_ff @(posedge clk) begin
    if (issue) begin
      read_step <= read_index;
      read_last <= (read_index == last_index);
      read_last_row <= (read_index >= last_row_index);
    end
    if (read_valid) begin
      lane_step <= read_step;
      lane_last <= read_last;
      lane_last_row <= read_last_row;
      for (int t = 0; t < Lanes; t++) begin
        lane_bits[t] <= store_bits[lane_bank[t]];
      end
    end
  end

  assign rsc = (code == CodeDoubleBinary) ? db_steps(
      rsc_state, lane_bits
  ) : rsc_steps(
      rsc_state, lane_bits
  );

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      rsc_state <= '0;
    end else if (lane_valid) begin
      rsc_state <= rsc.state;
    end
  end

  assign store_we = lane_valid && busy;
  assign store_index = lane_step;
  assign store_last_row = lane_last_row;
  assign store_parity = rsc.parity;
endmodule

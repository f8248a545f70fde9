// Per-entry constants of the incremental permutation, in segment and offset form.
// P and Q are split into segment and offset by shift-subtract, then P is doubled five
// times to get the pair step (2P) and the sub-window step (32P). The sequence takes a
// few cycles after start and runs only when the entry, K or the code changes.
// For the double-binary code k is N = K/2, positions are couples, a step is one couple
// (step P), a sub-window is 32 couples (32P), and the odd Q terms carry no P.
module wk_il_setup
  import wk_pkg::*;
#(
    parameter  int NumSiso  = 8,
    localparam int SegWidth = (NumSiso > 1) ? $clog2(NumSiso) : 1,
    localparam int OffWidth = $clog2(KMax / NumSiso),
    localparam int PosWidth = SegWidth + OffWidth
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   start,
    input  logic                                   db,
    input  logic      [  KWidth-1:0]               k,
    input  il_entry_t                              entry,
    output logic                                   ready,
    output logic      [PosWidth-1:0]               step_up,
    output logic      [PosWidth-1:0]               step_down,
    output logic      [PosWidth-1:0]               sub_step,
    output logic      [PosWidth-1:0]               top_start,
    output logic      [PosWidth-1:0]               last_start,
    output logic      [         1:0][PosWidth-1:0] even_add,
    output logic      [         1:0][PosWidth-1:0] odd_add,
    output logic      [ NumSiso-1:0][SegWidth-1:0] rotation,

    // The same constants as plain positions modulo K, for the lane check
    output logic [KWidth-1:0]             plain_step_up,
    output logic [KWidth-1:0]             plain_step_down,
    output logic [KWidth-1:0]             plain_sub_step,
    output logic [KWidth-1:0]             plain_top_start,
    output logic [KWidth-1:0]             plain_last_start,
    output logic [       1:0][KWidth-1:0] plain_even_add,
    output logic [       1:0][KWidth-1:0] plain_odd_add
);
  localparam int NumValues = 5;
  localparam int Doublings = 5;
  localparam int SegShift = $clog2(NumSiso);
  localparam logic [2:0] LastDoubling = 3'(Doublings - 1);

  typedef struct packed {
    logic [SegWidth-1:0] seg;
    logic [OffWidth-1:0] off;
  } pos_t;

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

  function automatic pos_t pos_neg(pos_t a, logic [OffWidth:0] length);
    pos_t result;
    logic [OffWidth-1:0] diff;
    diff = OffWidth'(length - {1'b0, a.off});
    if (a.off == '0) begin
      result.seg = -a.seg;
      result.off = '0;
    end else begin
      result.seg = ~a.seg;
      result.off = diff;
    end
    return result;
  endfunction

  // Sum of two positions below K, modulo K
  function automatic logic [KWidth-1:0] plain_add(logic [KWidth-1:0] a, logic [KWidth-1:0] b,
                                                  logic [KWidth-1:0] k_value);
    logic [KWidth:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, k_value}) ? KWidth'(sum - {1'b0, k_value}) : sum[KWidth-1:0];
  endfunction

  typedef enum logic [2:0] {
    SetupIdle,
    SetupDivide,
    SetupDouble,
    SetupNegate,
    SetupFinish
  } setup_state_e;

  setup_state_e state;
  logic [2:0] count;
  logic [OffWidth:0] len;
  logic [NumValues-1:0][KWidth-1:0] remainder;
  logic [NumValues-1:0][SegWidth-1:0] quotient;
  pos_t [NumValues-1:0] value;
  pos_t doubled;
  pos_t two_p;
  pos_t step;
  pos_t minus_step;
  logic db_q;
  logic [KWidth-1:0] threshold;
  logic [SegWidth-1:0] entry_p_low;
  logic [KWidth-1:0] modulus;
  logic [KWidth-1:0] plain_p;
  logic [1:0][KWidth-1:0] plain_q_odd;
  logic [KWidth-1:0] plain_doubled;
  logic [KWidth-1:0] plain_two_p;
  logic [KWidth-1:0] plain_step;
  logic [KWidth-1:0] plain_minus_step;
  logic [KWidth-1:0] plain_last_top;
  logic divide_done;
  logic double_done;

  // Values 0 to 3 are Q, value 4 is P
  for (genvar index = 0; index < NumValues; index++) begin : g_value
    assign value[index].seg = quotient[index];
    assign value[index].off = remainder[index][OffWidth-1:0];
  end

  assign threshold   = KWidth'(len) << count;
  assign divide_done = (count == '0);
  assign double_done = (count == LastDoubling);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SetupIdle;
      ready <= 1'b0;
    end else if (start) begin
      state <= SetupDivide;
      ready <= 1'b0;
    end else begin
      case (state)
        SetupIdle: begin
          state <= SetupIdle;
        end
        SetupDivide: begin
          if (divide_done) begin
            state <= SetupDouble;
          end
        end
        SetupDouble: begin
          if (double_done) begin
            state <= SetupNegate;
          end
        end
        SetupNegate: begin
          state <= SetupFinish;
        end
        SetupFinish: begin
          state <= SetupIdle;
          ready <= 1'b1;
        end
        default: begin
          state <= SetupIdle;
        end
      endcase
    end
  end

  // Datapath of the sequence
  always_ff @(posedge clk) begin
    if (start) begin
      len   <= (OffWidth + 1)'(k >> SegShift);
      count <= 3'(SegWidth - 1);
      for (int index = 0; index < 4; index++) begin
        remainder[index] <= KWidth'(entry.q[index]);
      end
      remainder[4] <= KWidth'(entry.p);
      quotient <= '0;
      entry_p_low <= entry.p[SegWidth-1:0];
      db_q <= db;
      modulus <= k;
      plain_p <= KWidth'(entry.p);
      plain_even_add[0] <= KWidth'(entry.q[0]);
      plain_even_add[1] <= KWidth'(entry.q[2]);
      plain_q_odd[0] <= KWidth'(entry.q[1]);
      plain_q_odd[1] <= KWidth'(entry.q[3]);
    end else begin
      case (state)
        SetupIdle: begin
        end
        SetupDivide: begin
          for (int index = 0; index < NumValues; index++) begin
            if (remainder[index] >= threshold) begin
              remainder[index] <= remainder[index] - threshold;
              for (int position = 0; position < SegWidth; position++) begin
                if (count == position[2:0]) begin
                  quotient[index][position] <= 1'b1;
                end
              end
            end
          end
          if (!divide_done) begin
            count <= count - 1'b1;
          end
        end
        SetupDouble: begin
          if (count == '0) begin
            doubled <= pos_add(value[4], value[4], len);
            two_p <= pos_add(value[4], value[4], len);
            plain_doubled <= plain_add(plain_p, plain_p, modulus);
            plain_two_p <= plain_add(plain_p, plain_p, modulus);
          end else begin
            doubled <= pos_add(doubled, doubled, len);
            plain_doubled <= plain_add(plain_doubled, plain_doubled, modulus);
          end
          count <= count + 1'b1;
        end
        SetupNegate: begin
          step <= db_q ? value[4] : two_p;
          minus_step <= pos_neg(db_q ? value[4] : two_p, len);
          plain_step <= db_q ? plain_p : plain_two_p;
          plain_minus_step <= db_q ? ((plain_p == '0) ? '0 : modulus - plain_p) :
              ((plain_two_p == '0) ? '0 : modulus - plain_two_p);
          // (P mod NumSiso) * L is P*L modulo K
          plain_last_top <= KWidth'(entry_p_low) * KWidth'(len);
        end
        SetupFinish: begin
          step_up <= step;
          step_down <= minus_step;
          sub_step <= doubled;
          top_start <= pos_add(doubled, minus_step, len);
          last_start <= pos_add({entry_p_low, OffWidth'(0)}, minus_step, len);
          even_add[0] <= value[0];
          even_add[1] <= value[2];
          odd_add[0] <= db_q ? value[1] : pos_add(value[4], value[1], len);
          odd_add[1] <= db_q ? value[3] : pos_add(value[4], value[3], len);
          for (int lane = 0; lane < NumSiso; lane++) begin
            rotation[lane] <= entry_p_low * lane[SegWidth-1:0];
          end
          plain_step_up <= plain_step;
          plain_step_down <= plain_minus_step;
          plain_sub_step <= plain_doubled;
          plain_top_start <= plain_add(plain_doubled, plain_minus_step, modulus);
          plain_last_start <= plain_add(plain_last_top, plain_minus_step, modulus);
          plain_odd_add[0] <= db_q ? plain_q_odd[0] : plain_add(plain_p, plain_q_odd[0], modulus);
          plain_odd_add[1] <= db_q ? plain_q_odd[1] : plain_add(plain_p, plain_q_odd[1], modulus);
        end
        default: begin
        end
      endcase
    end
  end
endmodule

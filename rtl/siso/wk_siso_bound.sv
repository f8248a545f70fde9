// Boundary metric storage of all decoders.
// Every decoder keeps the beta reached at the start of each sub-window in a
// single-port RAM addressed by code, bank and sub-window, and the alpha
// reached at its segment end in flops. Iteration i writes bank i mod 2 and
// reads bank (i-1) mod 2. The last sub-window of decoder d starts from the
// beta that decoder d+1 stored for its first sub-window, and the segment of
// decoder d from the alpha of decoder d-1. The binary code ends the chain in
// the tail beta and the state-0 start. The double-binary code closes it into a
// ring, so the last decoder takes the beta of decoder 0 and decoder 0 the alpha
// of the last decoder.
module wk_siso_bound
  import wk_siso_pkg::*;
#(
    parameter int NumSiso = 8,
    parameter int WindowWidth = 5
) (
    input logic clk,
    input logic adv,

    // Half-iteration set-up
    input logic double_binary,
    input logic code,
    input logic bank,
    input logic first_iter,
    input metric_vec_t tail_beta,

    // Start beta of a sub-window: read with its first step read, taken a cycle later
    input logic beta_rd,
    input logic [WindowWidth-1:0] beta_rd_window,
    input logic beta_take,
    input logic beta_take_last,
    output metric_vec_t [NumSiso-1:0] beta_start,

    // Beta reached at a sub-window start
    input logic beta_wr,
    input logic [WindowWidth-1:0] beta_wr_window,
    input metric_vec_t [NumSiso-1:0] beta_end,

    // Alpha at the segment ends
    input logic alpha_wr,
    input metric_vec_t [NumSiso-1:0] alpha_end,
    output metric_vec_t [NumSiso-1:0] alpha_start
);
  localparam int BetaDepth = NumCodes * NumBanks * (2 ** WindowWidth);
  localparam int BetaAddrWidth = $clog2(BetaDepth);
  localparam int MetricVecWidth = $bits(metric_vec_t);

  typedef logic [MetricVecWidth-1:0] metric_word_t;

  logic beta_en;
  logic [BetaAddrWidth-1:0] beta_addr;
  metric_word_t [NumSiso-1:0] beta_rdata;

  // The schedule never reads and writes in one cycle, see the checker
  assign beta_en   = adv && (beta_rd || beta_wr);
  assign beta_addr = beta_wr ? {code, bank, beta_wr_window} : {code, !bank, beta_rd_window};

  for (genvar lane = 0; lane < NumSiso; lane++) begin : g_lane
    metric_vec_t neighbour;

    wk_ram_1p #(
        .Width(MetricVecWidth),
        .Depth(BetaDepth)
    ) u_beta (
        .clk  (clk),
        .en   (beta_en),
        .we   (beta_wr),
        .addr (beta_addr),
        .wdata(metric_word_t'(beta_end[lane])),
        .rdata(beta_rdata[lane])
    );

    if (lane == NumSiso - 1) begin : g_last
      metric_vec_t ring;

      assign ring = first_iter ? UniformStart : metric_vec_t'(beta_rdata[0]);
      assign neighbour = double_binary ? ring : tail_beta;
    end else begin : g_next
      assign neighbour = first_iter ? UniformStart : metric_vec_t'(beta_rdata[lane+1]);
    end

    // Start beta
    always_ff @(posedge clk) begin
      if (adv && beta_take) begin
        if (beta_take_last) begin
          beta_start[lane] <= neighbour;
        end else begin
          beta_start[lane] <= first_iter ? UniformStart : metric_vec_t'(beta_rdata[lane]);
        end
      end
    end
  end

  // Segment-end alpha per lane, code and bank. Only the double-binary code reads that of
  // the last lane.
  metric_vec_t [NumSiso-1:0][NumCodes-1:0][NumBanks-1:0] alpha_q;
  metric_vec_t ring_alpha;

  always_ff @(posedge clk) begin
    if (adv && alpha_wr) begin
      for (int lane = 0; lane < NumSiso; lane++) begin
        alpha_q[lane][code][bank] <= alpha_end[lane];
      end
    end
  end

  assign ring_alpha = first_iter ? UniformStart : alpha_q[NumSiso-1][code][!bank];

  always_ff @(posedge clk) begin
    if (adv) begin
      alpha_start[0] <= double_binary ? ring_alpha : StateZeroStart;
      for (int lane = 1; lane < NumSiso; lane++) begin
        alpha_start[lane] <= first_iter ? UniformStart : alpha_q[lane-1][code][!bank];
      end
    end
  end

endmodule

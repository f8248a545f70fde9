// Tail metric unit: the beta at step K of both component codes.
// On start it takes the twelve tail LLRs and runs the three radix-2 backward
// steps of both codes side by side, one step per advancing cycle, from the
// state-0 start. A log-MAP job takes max* in every step.
module wk_siso_tail
  import wk_pkg::*;
  import wk_siso_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adv,
    input logic start,
    input logic log_map,
    input logic abort,
    input logic [NumTail-1:0][LlrWidth-1:0] tail_llr,
    output logic busy,
    output metric_vec_t [NumCodes-1:0] tail_beta
);
  localparam int StepCountWidth = $clog2(NumTailSteps + 1);
  localparam int LlrPerCode = 2 * NumTailSteps;
  localparam logic [StepCountWidth-1:0] AllSteps = StepCountWidth'(NumTailSteps);
  localparam logic [StepCountWidth-1:0] LastStep = StepCountWidth'(1);

  // Step order of each code: step K+2 down to K
  logic [NumCodes-1:0][NumTailSteps-1:0][1:0][LlrWidth-1:0] queue_q;
  logic [StepCountWidth-1:0] steps_left_q;
  metric_vec_t [NumCodes-1:0] beta_q;
  metric_vec_t [NumCodes-1:0] beta_in;
  metric_vec_t [NumCodes-1:0] beta_next;
  logic step;
  logic log_map_q;

  assign step = adv && (steps_left_q != '0);
  assign busy = (steps_left_q != '0);

  // Step control
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      steps_left_q <= '0;
    end else if (start) begin
      steps_left_q <= AllSteps;
    end else if (step) begin
      steps_left_q <= steps_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_map_q <= 1'b0;
    end else if (start) begin
      log_map_q <= log_map;
    end
  end

  // Tail LLRs in step order
  always_ff @(posedge clk) begin
    if (start) begin
      for (int code = 0; code < NumCodes; code++) begin
        for (int index = 0; index < NumTailSteps; index++) begin
          queue_q[code][index][0] <= tail_llr[code*LlrPerCode+2*(NumTailSteps-1-index)];
          queue_q[code][index][1] <= tail_llr[code*LlrPerCode+2*(NumTailSteps-1-index)+1];
        end
      end
    end else if (step) begin
      for (int code = 0; code < NumCodes; code++) begin
        queue_q[code] <= queue_q[code] >> (2 * LlrWidth);
      end
    end
  end

  // Radix-2 backward steps
  always_comb begin
    for (int code = 0; code < NumCodes; code++) begin
      beta_in[code] = (steps_left_q == AllSteps) ? StateZeroStart : beta_q[code];
      for (int state = 0; state < NumStates; state++) begin
        metric_t [1:0] candidate;
        metric_t diff;
        corr_t corr;
        for (int u = 0; u < 2; u++) begin
          candidate[u] = beta_in[code][next_state(state, u)];
          if (u == 0) candidate[u] += metric_t'(signed'(queue_q[code][0][0]));
          if (parity(state, u) == 0) candidate[u] += metric_t'(signed'(queue_q[code][0][1]));
        end
        diff = candidate[0] - candidate[1];
        corr = level_corr(diff[MetricWidth-1] ? lose_levels(diff) : win_levels(diff));
        beta_next[code][state] = (diff[MetricWidth-1] ? candidate[1] : candidate[0])
            + (log_map_q ? metric_t'(corr) : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      beta_q <= beta_next;
      if (steps_left_q == LastStep) begin
        tail_beta <= beta_next;
      end
    end
  end

endmodule

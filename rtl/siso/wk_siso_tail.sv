// Tail metric unit: the beta at step K of both component codes.
// On start it takes the twelve tail LLRs and runs three radix-2 backward
// steps per code, one step per advancing cycle, from the state-0 start.
module wk_siso_tail
  import wk_pkg::*;
  import wk_siso_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adv,
    input logic start,
    input logic abort,
    input logic [NumTail-1:0][LlrWidth-1:0] tail_llr,
    output logic busy,
    output metric_vec_t [NumCodes-1:0] tail_beta
);
  localparam int NumSteps = NumCodes * NumTailSteps;
  localparam int StepCountWidth = $clog2(NumSteps + 1);
  localparam int LlrPerCode = 2 * NumTailSteps;
  localparam logic [StepCountWidth-1:0] AllSteps = StepCountWidth'(NumSteps);
  localparam logic [StepCountWidth-1:0] CodeSteps = StepCountWidth'(NumTailSteps);

  // Step order: code 1 from step K+2 down to K, then code 2
  logic [NumSteps-1:0][1:0][LlrWidth-1:0] queue_q;
  logic [StepCountWidth-1:0] steps_left_q;
  logic start_pending_q;
  metric_vec_t beta_q;
  metric_vec_t beta_in;
  metric_vec_t beta_next;
  logic code_first;
  logic code_last;

  // Step control
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      start_pending_q <= 1'b0;
      steps_left_q <= '0;
    end else begin
      if (start) begin
        start_pending_q <= 1'b1;
      end else if (adv && start_pending_q) begin
        start_pending_q <= 1'b0;
        steps_left_q <= AllSteps;
      end else if (adv && steps_left_q != '0) begin
        steps_left_q <= steps_left_q - 1'b1;
      end
    end
  end

  assign busy = start_pending_q || (steps_left_q != '0);

  // Tail LLRs in step order
  always_ff @(posedge clk) begin
    if (start) begin
      for (int code = 0; code < NumCodes; code++) begin
        for (int step = 0; step < NumTailSteps; step++) begin
          queue_q[code*NumTailSteps+step][0] <= tail_llr[code*LlrPerCode+2*(NumTailSteps-1-step)];
          queue_q[code*NumTailSteps+step][1] <= tail_llr[code*LlrPerCode+2*(NumTailSteps-1-step)+1];
        end
      end
    end else if (adv && steps_left_q != '0) begin
      queue_q <= queue_q >> (2 * LlrWidth);
    end
  end

  // Radix-2 backward step
  assign code_first = (steps_left_q == AllSteps) || (steps_left_q == CodeSteps);
  assign code_last = (steps_left_q == CodeSteps + 1'b1) || (steps_left_q == StepCountWidth'(1'b1));
  assign beta_in = code_first ? StateZeroStart : beta_q;

  always_comb begin
    for (int state = 0; state < NumStates; state++) begin
      metric_t [1:0] candidate;
      for (int u = 0; u < 2; u++) begin
        candidate[u] = beta_in[next_state(state, u)];
        if (u == 0) candidate[u] += metric_t'(signed'(queue_q[0][0]));
        if (parity(state, u) == 0) candidate[u] += metric_t'(signed'(queue_q[0][1]));
      end
      beta_next[state] = metric_ge(candidate[0], candidate[1]) ? candidate[0] : candidate[1];
    end
  end

  always_ff @(posedge clk) begin
    if (adv && steps_left_q != '0) begin
      beta_q <= beta_next;
      if (code_last) begin
        tail_beta[steps_left_q==StepCountWidth'(1'b1)] <= beta_next;
      end
    end
  end

endmodule

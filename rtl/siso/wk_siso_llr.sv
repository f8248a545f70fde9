// Output unit of one decoder: LLRs, extrinsics and decisions of a step pair.
// Alpha and beta are normalized to state 0, every two-step path gets its
// exact integer metric, and the four (u1, u2) groups are reduced by max trees.
// Every stage is registered and the unit advances only with adv, so its
// latency is LlrStages advancing cycles from the forward recursion.
module wk_siso_llr
  import wk_pkg::*;
  import wk_siso_pkg::*;
(
    input logic clk,
    input logic adv,

    input metric_vec_t alpha,
    input metric_vec_t beta,
    input branch_vec_t branch,
    input logic [1:0][StepWidth-1:0] sys_apr,
    input logic [1:0] oth_in,

    output logic [1:0][ExtWidth-1:0] ext,
    output logic [1:0] dec,
    output logic [1:0] oth
);
  localparam int NumGroups = 4;
  localparam int GroupSize = NumStates;

  typedef logic signed [MetricWidth-1:0] norm_t;
  typedef logic signed [PathSumWidth-1:0] path_sum_t;
  typedef logic signed [LlrSumWidth-1:0] llr_t;

  function automatic path_sum_t max_sum(path_sum_t x, path_sum_t y);
    return (x >= y) ? x : y;
  endfunction

  // Stage 1: normalized metrics
  norm_t [NumStates-1:0] alpha_norm_q;
  norm_t [NumStates-1:0] beta_norm_q;
  branch_vec_t branch_q;
  logic [1:0][StepWidth-1:0] sys_apr_q1;
  logic [1:0] oth_q1;

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int state = 0; state < NumStates; state++) begin
        alpha_norm_q[state] <= norm_t'(alpha[state] - alpha[0]);
        beta_norm_q[state]  <= norm_t'(beta[state] - beta[0]);
      end
      branch_q   <= branch;
      sys_apr_q1 <= sys_apr;
      oth_q1     <= oth_in;
    end
  end

  // Stage 2: path metrics, group 2*u1 + u2, one path per start state
  path_sum_t [NumGroups-1:0][GroupSize-1:0] path_sum_q;
  logic [1:0][StepWidth-1:0] sys_apr_q2;
  logic [1:0] oth_q2;

  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    for (genvar start = 0; start < GroupSize; start++) begin : g_start
      localparam int End = path_end(start, group);
      localparam int Branch = path_branch(start, group);
      always_ff @(posedge clk) begin
        if (adv) begin
          path_sum_q[group][start] <= path_sum_t'(alpha_norm_q[start])
              + path_sum_t'(signed'(branch_q[Branch])) + path_sum_t'(beta_norm_q[End]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      sys_apr_q2 <= sys_apr_q1;
      oth_q2 <= oth_q1;
    end
  end

  // Stage 3: eight paths to two per group
  path_sum_t [NumGroups-1:0][1:0] half_max_q;
  logic [1:0][StepWidth-1:0] sys_apr_q3;
  logic [1:0] oth_q3;

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int group = 0; group < NumGroups; group++) begin
        for (int half = 0; half < 2; half++) begin
          half_max_q[group][half] <= max_sum(
              max_sum(
                  path_sum_q[group][4*half], path_sum_q[group][4*half+1]
              ),
              max_sum(
                  path_sum_q[group][4*half+2], path_sum_q[group][4*half+3])
          );
        end
      end
      sys_apr_q3 <= sys_apr_q2;
      oth_q3 <= oth_q2;
    end
  end

  // Stage 4: group maxima, then per bit the best path with the bit 0 or 1
  path_sum_t [NumGroups-1:0] group_max;
  path_sum_t [1:0] zero_max_q;
  path_sum_t [1:0] one_max_q;
  logic [1:0][StepWidth-1:0] sys_apr_q4;
  logic [1:0] oth_q4;

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      group_max[group] = max_sum(half_max_q[group][0], half_max_q[group][1]);
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      zero_max_q[0] <= max_sum(group_max[0], group_max[1]);
      one_max_q[0]  <= max_sum(group_max[2], group_max[3]);
      zero_max_q[1] <= max_sum(group_max[0], group_max[2]);
      one_max_q[1]  <= max_sum(group_max[1], group_max[3]);
      sys_apr_q4    <= sys_apr_q3;
      oth_q4        <= oth_q3;
    end
  end

  // Stage 5: LLRs
  llr_t [1:0] llr_q;
  logic [1:0][StepWidth-1:0] sys_apr_q5;
  logic [1:0] oth_q5;

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int e = 0; e < 2; e++) begin
        llr_q[e] <= llr_t'(zero_max_q[e]) - llr_t'(one_max_q[e]);
      end
      sys_apr_q5 <= sys_apr_q4;
      oth_q5 <= oth_q4;
    end
  end

  // Stage 6: saturated extrinsic and decision
  llr_t [1:0] extrinsic;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      extrinsic[e] = llr_q[e] - llr_t'(signed'(sys_apr_q5[e]));
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int e = 0; e < 2; e++) begin
        if (extrinsic[e] > llr_t'(ExtMax)) begin
          ext[e] <= ExtWidth'(ExtMax);
        end else if (extrinsic[e] < -llr_t'(ExtMax)) begin
          ext[e] <= ExtWidth'(-ExtMax);
        end else begin
          ext[e] <= unsigned'(extrinsic[e][ExtWidth-1:0]);
        end
        dec[e] <= unsigned'(llr_q[e][LlrSumWidth-1]);
      end
      oth <= oth_q5;
    end
  end

endmodule

// Output unit of one decoder: LLRs, extrinsics, decisions and soft-output exports of a
// step pair or couple. Alpha and beta are normalized to state 0, every radix-4 path gets
// its exact integer metric, and eight groups are reduced by fixed trees of pairwise max*.
// Four group the paths by (u1, u2), or by the couple value xy, and the other four group
// the same path sums by the two parity bits, or by (Y, W). The correction of max* is zero
// in max-log mode, so both modes share the trees and the depth. Every stage is registered
// and the unit advances only with adv, so its latency is LlrStages advancing cycles.
module wk_siso_llr
  import wk_pkg::*;
  import wk_siso_pkg::*;
(
    input logic clk,
    input logic adv,
    input logic double_binary,
    input logic log_map,
    input logic export_soft,

    input metric_vec_t alpha,
    input metric_vec_t beta,
    input trans_vec_t branch,
    input sym_vec_t sym,
    input logic [1:0] oth_in,
    input logic [1:0][LlrWidth-1:0] sys_in,
    input logic [1:0][LlrWidth-1:0] par_in,

    output logic [1:0][ExtWidth-1:0] ext,
    output logic [ExtWidth-1:0] ext11,
    output logic [1:0] dec,
    output logic [1:0] oth,
    output logic [1:0][LlrWidth-1:0] exp_sys,
    output logic [1:0][LlrWidth-1:0] exp_par
);
  localparam int NumGroups = 4;
  localparam int NumTrees = 2 * NumGroups;
  localparam int ParityTree = NumGroups;
  localparam int GroupSize = NumStates;
  localparam int ChannelStages = LlrStages - 1;

  typedef logic signed [MetricWidth-1:0] norm_t;
  typedef logic signed [PathSumWidth-1:0] path_sum_t;
  typedef logic signed [LlrSumWidth-1:0] llr_t;

  typedef logic signed [PathSumWidth:0] path_diff_t;

  // Channel LLRs of a step pair or couple as read, systematic in 0 and parity in 1
  typedef logic [1:0][1:0][LlrWidth-1:0] channel_t;

  // Pairwise max* of exact sums. The trees add at most 4 * 3 to a sum, which the path sum
  // width leaves room for.
  function automatic path_sum_t max_star(path_sum_t x, path_sum_t y, logic correct);
    path_diff_t diff;
    logic x_wins;
    corr_level_t level;
    diff   = path_diff_t'(x) - path_diff_t'(y);
    x_wins = !diff[PathSumWidth];
    if (x_wins) begin
      level = {diff == 0, diff <= path_diff_t'(CorrGapTwo), diff <= path_diff_t'(CorrGapOne)};
    end else begin
      level = {1'b0, diff >= path_diff_t'(-CorrGapTwo), diff >= path_diff_t'(-CorrGapOne)};
    end
    return (x_wins ? x : y) + (correct ? path_sum_t'(level_corr(level)) : '0);
  endfunction

  function automatic logic [ExtWidth-1:0] saturate(llr_t value);
    if (value > llr_t'(ExtMax)) return ExtWidth'(ExtMax);
    if (value < -llr_t'(ExtMax)) return ExtWidth'(-ExtMax);
    return unsigned'(value[ExtWidth-1:0]);
  endfunction

  function automatic logic [LlrWidth-1:0] saturate_llr(llr_t value);
    if (value > llr_t'(LlrMax)) return LlrWidth'(LlrMax);
    if (value < -llr_t'(LlrMax)) return LlrWidth'(-LlrMax);
    return unsigned'(value[LlrWidth-1:0]);
  endfunction

  // Channel LLRs beside the first seven stages. They and the parity leaves hold in a job
  // without export, which keeps the export trees from toggling.
  channel_t [ChannelStages-1:0] channel_q;

  always_ff @(posedge clk) begin
    if (adv && export_soft) begin
      channel_q[0] <= {par_in, sys_in};
      for (int stage = 1; stage < ChannelStages; stage++) begin
        channel_q[stage] <= channel_q[stage-1];
      end
    end
  end

  // Stage 1: normalized metrics, and the part of each soft value that the extrinsic
  // leaves out. That is the systematic plus a-priori value of each binary step, and
  // G(xy) - G(00) of a couple, which is La(xy) less the LLRs of its ones.
  norm_t [NumStates-1:0] alpha_norm_q;
  norm_t [NumStates-1:0] beta_norm_q;
  trans_vec_t branch_q;
  logic [2:0][StepWidth-1:0] prior_q1;
  logic [1:0] oth_q1;

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int state = 0; state < NumStates; state++) begin
        alpha_norm_q[state] <= norm_t'(alpha[state] - alpha[0]);
        beta_norm_q[state]  <= norm_t'(beta[state] - beta[0]);
      end
      branch_q <= branch;
      if (double_binary) begin
        prior_q1[0] <= sym[2] - sym[0];
        prior_q1[1] <= sym[1] - sym[0];
        prior_q1[2] <= sym[3] - sym[0];
      end else begin
        prior_q1 <= {StepWidth'(0), sym[1:0]};
      end
      oth_q1 <= oth_in;
    end
  end

  // Stage 2: path metrics, one path per start state, in the leaf order of the trees. Group
  // 2*u1 + u2 of the binary code is path 2*u1 + u2, and group xy of the double-binary code
  // the path with couple value xy. Leaf s takes the path from state s, so the double-binary
  // code takes it from the slot that holds state s.
  path_sum_t [NumTrees-1:0][GroupSize-1:0] path_sum_q;
  path_sum_t [NumGroups-1:0][GroupSize-1:0] slot_sum;
  logic [2:0][StepWidth-1:0] prior_q2;
  logic [1:0] oth_q2;

  for (genvar group = 0; group < NumGroups; group++) begin : g_group
    for (genvar start = 0; start < GroupSize; start++) begin : g_start
      localparam int End = path_end(start, group);
      localparam int DbPath = db_couple_path(group);
      localparam int DbEnd = path_end(start, DbPath);
      metric_t branch_sel;
      norm_t   beta_sel;

      // Only the groups whose couple value is another path's take a select
      if (DbPath == group) begin : g_same
        assign branch_sel = branch_q[start][group];
        assign beta_sel   = beta_norm_q[End];
      end else begin : g_other
        assign branch_sel = double_binary ? branch_q[start][DbPath] : branch_q[start][group];
        assign beta_sel   = double_binary ? beta_norm_q[DbEnd] : beta_norm_q[End];
      end

      assign slot_sum[group][start] = path_sum_t'(alpha_norm_q[start])
          + path_sum_t'(signed'(branch_sel)) + path_sum_t'(beta_sel);
    end

    for (genvar leaf = 0; leaf < GroupSize; leaf++) begin : g_leaf
      localparam int DbSlot = db_state_slot(leaf);

      always_ff @(posedge clk) begin
        if (adv) begin
          path_sum_q[group][leaf] <=
              double_binary ? slot_sum[group][DbSlot] : slot_sum[group][leaf];
        end
      end
    end
  end

  // The same path sums by parity bits (c1, c2) of a step pair, leaf s from state s, or by
  // redundancy (Y, W) of a couple, leaves in ascending natural branch number
  for (genvar group = 0; group < NumGroups; group++) begin : g_parity_group
    for (genvar leaf = 0; leaf < GroupSize; leaf++) begin : g_leaf
      localparam int Path = parity_path(leaf, group);
      localparam int DbBranch = db_redundancy_branch(group, leaf);
      localparam int DbCouple = DbBranch % 4;
      localparam int DbSlot = db_state_slot(DbBranch / 4);

      always_ff @(posedge clk) begin
        if (adv && export_soft) begin
          path_sum_q[ParityTree+group][leaf] <=
              double_binary ? slot_sum[DbCouple][DbSlot] : slot_sum[Path][leaf];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      prior_q2 <= prior_q1;
      oth_q2   <= oth_q1;
    end
  end

  // Stage 3: leaves 2i and 2i+1
  path_sum_t [NumTrees-1:0][3:0] quarter_q;
  logic [2:0][StepWidth-1:0] prior_q3;
  logic [1:0] oth_q3;

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int group = 0; group < NumTrees; group++) begin
        for (int pair = 0; pair < 4; pair++) begin
          quarter_q[group][pair] <=
              max_star(path_sum_q[group][2*pair], path_sum_q[group][2*pair+1], log_map);
        end
      end
      prior_q3 <= prior_q2;
      oth_q3   <= oth_q2;
    end
  end

  // Stage 4: leaves 0 to 3 and 4 to 7
  path_sum_t [NumTrees-1:0][1:0] half_q;
  logic [2:0][StepWidth-1:0] prior_q4;
  logic [1:0] oth_q4;

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int group = 0; group < NumTrees; group++) begin
        for (int half = 0; half < 2; half++) begin
          half_q[group][half] <=
              max_star(quarter_q[group][2*half], quarter_q[group][2*half+1], log_map);
        end
      end
      prior_q4 <= prior_q3;
      oth_q4   <= oth_q3;
    end
  end

  // Stage 5: group values M(g)
  path_sum_t [NumTrees-1:0] group_q;
  logic [2:0][StepWidth-1:0] prior_q5;
  logic [1:0] oth_q5;

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int group = 0; group < NumTrees; group++) begin
        group_q[group] <= max_star(half_q[group][0], half_q[group][1], log_map);
      end
      prior_q5 <= prior_q4;
      oth_q5   <= oth_q4;
    end
  end

  // Stage 6: per bit the groups with the bit 0 or 1. With the groups in couple order these
  // are also the A and B decisions of a couple.
  path_sum_t [NumGroups-1:0] group_q6;
  path_sum_t [1:0] zero_max_q;
  path_sum_t [1:0] one_max_q;
  path_sum_t [1:0] parity_zero_q;
  path_sum_t [1:0] parity_one_q;
  logic [2:0][StepWidth-1:0] prior_q6;
  logic [1:0] oth_q6;

  always_ff @(posedge clk) begin
    if (adv) begin
      zero_max_q[0]    <= max_star(group_q[0], group_q[1], log_map);
      one_max_q[0]     <= max_star(group_q[2], group_q[3], log_map);
      zero_max_q[1]    <= max_star(group_q[0], group_q[2], log_map);
      one_max_q[1]     <= max_star(group_q[1], group_q[3], log_map);
      parity_zero_q[0] <= max_star(group_q[ParityTree], group_q[ParityTree+1], log_map);
      parity_one_q[0]  <= max_star(group_q[ParityTree+2], group_q[ParityTree+3], log_map);
      parity_zero_q[1] <= max_star(group_q[ParityTree], group_q[ParityTree+2], log_map);
      parity_one_q[1]  <= max_star(group_q[ParityTree+1], group_q[ParityTree+3], log_map);
      group_q6         <= group_q[NumGroups-1:0];
      prior_q6         <= prior_q5;
      oth_q6           <= oth_q5;
    end
  end

  // Stage 7: bit LLRs, which give the decisions of both codes, and the soft values of the
  // extrinsics: the bit LLRs again, or Lambda(xy) = M(xy) - M(00) of the values 10, 01 and 11
  llr_t [1:0] llr_q;
  llr_t [1:0] parity_llr_q;
  llr_t [1:0] bit_llr;
  llr_t [2:0] symbol_llr;
  llr_t [2:0] soft_q;
  logic [2:0][StepWidth-1:0] prior_q7;
  logic [1:0] oth_q7;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      bit_llr[e] = llr_t'(zero_max_q[e]) - llr_t'(one_max_q[e]);
    end
    symbol_llr[0] = llr_t'(group_q6[2]) - llr_t'(group_q6[0]);
    symbol_llr[1] = llr_t'(group_q6[1]) - llr_t'(group_q6[0]);
    symbol_llr[2] = llr_t'(group_q6[3]) - llr_t'(group_q6[0]);
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int e = 0; e < 2; e++) begin
        llr_q[e] <= bit_llr[e];
        parity_llr_q[e] <= llr_t'(parity_zero_q[e]) - llr_t'(parity_one_q[e]);
      end
      soft_q   <= double_binary ? symbol_llr : {llr_t'(0), bit_llr};
      prior_q7 <= prior_q6;
      oth_q7   <= oth_q6;
    end
  end

  // Stage 8: saturated extrinsics, decisions and exports. The binary code writes zero to
  // the value of 11. An export is the bit LLR less the channel LLR as read, so for a binary
  // step the systematic export keeps the scaled a-priori value.
  llr_t [2:0] extrinsic;

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      extrinsic[s] = soft_q[s] - llr_t'(signed'(prior_q7[s]));
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      for (int e = 0; e < 2; e++) begin
        ext[e] <= saturate(extrinsic[e]);
        dec[e] <= unsigned'(llr_q[e][LlrSumWidth-1]);
      end
      ext11 <= saturate(extrinsic[2]);
      oth   <= oth_q7;
      for (int e = 0; e < 2; e++) begin
        exp_sys[e] <= saturate_llr(llr_q[e] - llr_t'(signed'(channel_q[ChannelStages-1][0][e])));
        exp_par[e] <= saturate_llr(
            parity_llr_q[e] - llr_t'(signed'(channel_q[ChannelStages-1][1][e]))
        );
      end
    end
  end

endmodule

// Radix-4 add-compare-select over all eight states, combinational.
// Each state adds the branch of each of its four radix-4 transitions and keeps
// the largest under the 10-bit modulo compare. The six pairwise compares run in
// parallel so that one adder and one subtractor sit in the recursion loop.
// In log-MAP mode the same differences give the winner's gap to every loser, and
// the correction T of the smallest gap leaves as a 2-bit term per state. The next
// step adds it together with the branch, so the loop keeps a single carry-propagate
// adder, and the term is zero in max-log mode.
module wk_siso_acs4
  import wk_pkg::*;
  import wk_siso_pkg::*;
#(
    parameter bit Forward = 1'b0
) (
    input  logic        log_map,
    input  metric_vec_t metric_in,
    input  corr_vec_t   corr_in,
    input  trans_vec_t  branch,
    output metric_vec_t metric_out,
    output corr_vec_t   corr_out
);

  for (genvar state = 0; state < NumStates; state++) begin : g_state
    metric_t [NumPaths-1:0] candidate;
    metric_t diff01;
    metric_t diff02;
    metric_t diff03;
    metric_t diff12;
    metric_t diff13;
    metric_t diff23;
    logic ge01;
    logic ge02;
    logic ge03;
    logic ge12;
    logic ge13;
    logic ge23;
    logic [NumPaths-1:0] select;
    corr_level_t [NumPaths-1:0] level;

    // Add, with the term of the previous step
    for (genvar n = 0; n < NumPaths; n++) begin : g_path
      localparam int Start = Forward ? merge_start(state, n) : state;
      localparam int Path = Forward ? merge_path(state, n) : n;
      localparam int Other = Forward ? Start : path_end(state, n);
      assign candidate[n] = metric_in[Other] + metric_t'(corr_in[Other]) + branch[Start][Path];
    end

    // Compare
    assign diff01 = candidate[0] - candidate[1];
    assign diff02 = candidate[0] - candidate[2];
    assign diff03 = candidate[0] - candidate[3];
    assign diff12 = candidate[1] - candidate[2];
    assign diff13 = candidate[1] - candidate[3];
    assign diff23 = candidate[2] - candidate[3];

    assign ge01 = !diff01[MetricWidth-1];
    assign ge02 = !diff02[MetricWidth-1];
    assign ge03 = !diff03[MetricWidth-1];
    assign ge12 = !diff12[MetricWidth-1];
    assign ge13 = !diff13[MetricWidth-1];
    assign ge23 = !diff23[MetricWidth-1];

    // Select, ties to the lower index so that exactly one wins
    assign select[0] = ge01 && ge02 && ge03;
    assign select[1] = !ge01 && ge12 && ge13;
    assign select[2] = !ge02 && !ge12 && ge23;
    assign select[3] = !ge03 && !ge13 && !ge23;

    always_comb begin
      metric_out[state] = '0;
      for (int n = 0; n < NumPaths; n++) begin
        metric_out[state] |= select[n] ? candidate[n] : '0;
      end
    end

    // Correction of each candidate as the winner, from its gaps to the other three
    assign level[0] = win_levels(diff01) | win_levels(diff02) | win_levels(diff03);
    assign level[1] = lose_levels(diff01) | win_levels(diff12) | win_levels(diff13);
    assign level[2] = lose_levels(diff02) | lose_levels(diff12) | win_levels(diff23);
    assign level[3] = lose_levels(diff03) | lose_levels(diff13) | lose_levels(diff23);

    always_comb begin
      corr_level_t winner_level;
      winner_level = '0;
      for (int n = 0; n < NumPaths; n++) begin
        winner_level |= select[n] ? level[n] : '0;
      end
      corr_out[state] = log_map ? level_corr(winner_level) : '0;
    end
  end

endmodule

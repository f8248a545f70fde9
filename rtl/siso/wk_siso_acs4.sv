// Radix-4 add-compare-select over all eight states, combinational.
// Each state adds the branch of each of its four radix-4 transitions and keeps
// the largest under the 10-bit modulo compare. The six pairwise compares run in
// parallel so that one adder and one subtractor sit in the recursion loop.
module wk_siso_acs4
  import wk_siso_pkg::*;
#(
    parameter bit Forward = 1'b0
) (
    input  metric_vec_t metric_in,
    input  trans_vec_t  branch,
    output metric_vec_t metric_out
);

  for (genvar state = 0; state < NumStates; state++) begin : g_state
    metric_t [NumPaths-1:0] candidate;
    logic ge01;
    logic ge02;
    logic ge03;
    logic ge12;
    logic ge13;
    logic ge23;
    logic [NumPaths-1:0] select;

    // Add
    for (genvar n = 0; n < NumPaths; n++) begin : g_path
      localparam int Start = Forward ? merge_start(state, n) : state;
      localparam int Path = Forward ? merge_path(state, n) : n;
      localparam int Other = Forward ? Start : path_end(state, n);
      assign candidate[n] = metric_in[Other] + branch[Start][Path];
    end

    // Compare
    assign ge01 = metric_ge(candidate[0], candidate[1]);
    assign ge02 = metric_ge(candidate[0], candidate[2]);
    assign ge03 = metric_ge(candidate[0], candidate[3]);
    assign ge12 = metric_ge(candidate[1], candidate[2]);
    assign ge13 = metric_ge(candidate[1], candidate[3]);
    assign ge23 = metric_ge(candidate[2], candidate[3]);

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
  end

endmodule

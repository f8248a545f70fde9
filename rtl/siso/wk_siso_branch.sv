// Branch metric of every radix-4 transition, indexed by start slot and path.
// The binary code adds the metrics of the two steps of a pair, the double-binary code
// gamma(xy, Y, W) of one couple. Each transition takes the branch of its own code, so
// the recursions and the output unit need not know the code.
module wk_siso_branch
  import wk_pkg::*;
  import wk_siso_pkg::*;
(
    input logic double_binary,
    input sym_vec_t sym,
    input logic [1:0][LlrWidth-1:0] par,
    output trans_vec_t trans
);
  branch_vec_t binary_branch;
  branch_vec_t db_branch;

  assign binary_branch = branch_metrics(sym[1:0], par);
  assign db_branch = db_branch_metrics(sym, par);

  for (genvar start = 0; start < NumStates; start++) begin : g_start
    for (genvar path = 0; path < NumPaths; path++) begin : g_path
      localparam int BinaryBranch = path_branch(start, path);
      localparam int DbBranch = db_path_branch(start, path);
      assign trans[start][path] = double_binary ? db_branch[DbBranch] : binary_branch[BinaryBranch];
    end
  end

endmodule

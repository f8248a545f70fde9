// Trellis, metric types and pipeline depths of the SISO array
package wk_siso_pkg;
  import wk_pkg::*;

  // Trellis
  localparam int NumStates = 8;
  localparam int NumPaths = 4;
  localparam int NumBranches = 16;
  localparam int NumTailSteps = 3;
  localparam int NumCodes = 2;
  localparam int NumBanks = 2;

  // Datapath widths
  localparam int StepWidth = 8;
  localparam int PathSumWidth = 12;
  localparam int LlrSumWidth = 14;
  localparam int PairOffsetWidth = $clog2(SubWindowPairs);

  // Pipeline depths in advancing cycles. A read of slot k reaches the
  // backward recursion at k + BwdDelay, and the forward pass of a sub-window
  // reads the reversal buffer one sub-window later.
  localparam int InputStages = 3;
  localparam int BwdDelay = SisoRdLatency + InputStages;
  localparam int FwdOffset = SubWindowPairs + BwdDelay;
  localparam int FwdAcsStage = 2;
  localparam int LlrStages = 6;
  localparam int FwdDelay = FwdAcsStage + LlrStages;

  typedef logic [MetricWidth-1:0] metric_t;
  typedef metric_t [NumStates-1:0] metric_vec_t;
  typedef metric_t [NumBranches-1:0] branch_vec_t;

  // Metric start values
  localparam metric_t Penalty = metric_t'(-StartPenalty);
  localparam metric_vec_t UniformStart = '0;
  localparam metric_vec_t StateZeroStart = metric_vec_t'({
    {(NumStates - 1) {Penalty}}, metric_t'(0)
  });

  // Reversal buffer word: inputs of a step pair and the beta after it
  typedef struct packed {
    metric_vec_t beta;
    logic [1:0][StepWidth-1:0] sys_apr;
    logic [1:0][LlrWidth-1:0] par;
    logic [1:0] oth;
  } rev_entry_t;

  // Encoder step
  function automatic int next_state(int state, int u);
    int a1 = (state >>> 2) & 1;
    int a2 = (state >>> 1) & 1;
    int a3 = state & 1;
    int a = u ^ a1 ^ a3;
    return 4 * a + 2 * a1 + a2;
  endfunction

  function automatic int parity(int state, int u);
    int a1 = (state >>> 2) & 1;
    int a2 = (state >>> 1) & 1;
    int a3 = state & 1;
    int a = u ^ a1 ^ a3;
    return a ^ a2 ^ a3;
  endfunction

  // Radix-4 paths: path p = 2*u1 + u2 leaves state start
  function automatic int path_end(int start, int path);
    int u1 = (path >>> 1) & 1;
    int u2 = path & 1;
    return next_state(next_state(start, u1), u2);
  endfunction

  // Branch index 8*u1 + 4*c1 + 2*u2 + c2
  function automatic int path_branch(int start, int path);
    int u1 = (path >>> 1) & 1;
    int u2 = path & 1;
    int mid = next_state(start, u1);
    return 8 * u1 + 4 * parity(start, u1) + 2 * u2 + parity(mid, u2);
  endfunction

  // Start state and path of the n-th path that ends in state
  function automatic int merge_start(int state, int n);
    int count = 0;
    for (int start = 0; start < NumStates; start++) begin
      for (int path = 0; path < NumPaths; path++) begin
        if (path_end(start, path) == state) begin
          if (count == n) return start;
          count++;
        end
      end
    end
    return 0;
  endfunction

  function automatic int merge_path(int state, int n);
    int count = 0;
    for (int start = 0; start < NumStates; start++) begin
      for (int path = 0; path < NumPaths; path++) begin
        if (path_end(start, path) == state) begin
          if (count == n) return path;
          count++;
        end
      end
    end
    return 0;
  endfunction

  // Modulo compare: x >= y when (x - y) mod 1024 < 512
  function automatic logic metric_ge(metric_t x, metric_t y);
    metric_t diff = x - y;
    return !diff[MetricWidth-1];
  endfunction

  // Branch metrics of a step pair from its two steps
  function automatic branch_vec_t branch_metrics(logic [1:0][StepWidth-1:0] sys_apr,
                                                 logic [1:0][LlrWidth-1:0] par);
    branch_vec_t branch;
    metric_t [1:0][3:0] step_metric;
    for (int e = 0; e < 2; e++) begin
      for (int uc = 0; uc < 4; uc++) begin
        step_metric[e][uc] = '0;
        if (uc[1] == 1'b0) step_metric[e][uc] += metric_t'(signed'(sys_apr[e]));
        if (uc[0] == 1'b0) step_metric[e][uc] += metric_t'(signed'(par[e]));
      end
    end
    for (int b = 0; b < NumBranches; b++) begin
      branch[b] = step_metric[0][b[3:2]] + step_metric[1][b[1:0]];
    end
    return branch;
  endfunction

endpackage

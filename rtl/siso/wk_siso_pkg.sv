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
  localparam int NumSymbols = 4;

  // A double-binary sub-window is 32 couples and takes 32 slots, a binary one 16 pairs
  localparam int DbSubWindowSlots = DbSubWindowSteps;
  localparam int RevDepth = DbSubWindowSlots;
  localparam int OffsetWidth = $clog2(RevDepth);

  // Pipeline depths in advancing cycles. A read of slot k reaches the
  // backward recursion at k + BwdDelay, and the forward pass of a sub-window
  // reads the reversal buffer one sub-window later.
  localparam int InputStages = 3;
  localparam int BwdDelay = SisoRdLatency + InputStages;
  localparam int FwdOffset = SubWindowPairs + BwdDelay;
  localparam int DbFwdOffset = DbSubWindowSlots + BwdDelay;
  localparam int FwdAcsStage = 2;
  localparam int LlrStages = 8;
  localparam int FwdDelay = FwdAcsStage + LlrStages;

  typedef logic [MetricWidth-1:0] metric_t;
  typedef metric_t [NumStates-1:0] metric_vec_t;
  typedef metric_t [NumBranches-1:0] branch_vec_t;
  typedef metric_t [NumStates-1:0][NumPaths-1:0] trans_vec_t;

  // Log-MAP correction T(d) of a metric gap d, 3 at d = 0, 2 up to CorrGapTwo, 1 up to
  // CorrGapOne and 0 beyond. A recursion carries it as a term per state beside the metric.
  localparam int CorrWidth = 2;
  localparam int CorrGapTwo = 3;
  localparam int CorrGapOne = 8;

  typedef logic [CorrWidth-1:0] corr_t;
  typedef corr_t [NumStates-1:0] corr_vec_t;

  // Levels of T as a thermometer, bit n set when T > n, so that the largest of several
  // corrections is the OR of their levels
  typedef logic [2:0] corr_level_t;

  // Metric start values
  localparam metric_t Penalty = metric_t'(-StartPenalty);
  localparam metric_vec_t UniformStart = '0;
  localparam metric_vec_t StateZeroStart = metric_vec_t'({
    {(NumStates - 1) {Penalty}}, metric_t'(0)
  });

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

  // Modulo compare: x >= y when diff = (x - y) mod 1024 is below 512. Levels of T(x - y)
  // when x wins, and of T(y - x) when y wins.
  typedef logic signed [MetricWidth-1:0] gap_t;

  function automatic corr_level_t win_levels(metric_t diff);
    gap_t gap = signed'(diff);
    return {gap == 0, gap <= gap_t'(CorrGapTwo), gap <= gap_t'(CorrGapOne)};
  endfunction

  function automatic corr_level_t lose_levels(metric_t diff);
    gap_t gap = signed'(diff);
    return {gap == 0, gap >= gap_t'(-CorrGapTwo), gap >= gap_t'(-CorrGapOne)};
  endfunction

  function automatic corr_t level_corr(corr_level_t level);
    return {level[1], ^level};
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

  // Step inputs after the a-priori scaling, Ls + La of a binary step or G(xy) of a couple
  typedef logic [NumSymbols-1:0][StepWidth-1:0] sym_vec_t;

  // Reversal buffer word: inputs of a step pair or couple and the beta after it
  typedef struct packed {
    metric_vec_t beta;
    sym_vec_t sym;
    logic [1:0][LlrWidth-1:0] sys;
    logic [1:0][LlrWidth-1:0] par;
    logic [1:0] oth;
  } rev_entry_t;

  // Double-binary encoder step from state (a1, a2, a3) with couple xy = 2*A + B
  function automatic int db_feedback(int state, int couple);
    int a1 = (state >>> 2) & 1;
    int a3 = state & 1;
    int a = (couple >>> 1) ^ couple ^ a1 ^ a3;
    return a & 1;
  endfunction

  function automatic int db_next_state(int state, int couple);
    int a1 = (state >>> 2) & 1;
    int a2 = (state >>> 1) & 1;
    int b = couple & 1;
    return 4 * db_feedback(state, couple) + 2 * (a1 ^ b) + (a2 ^ b);
  endfunction

  // Redundancy 2*Y + W
  function automatic int db_redundancy(int state, int couple);
    int a2 = (state >>> 1) & 1;
    int a3 = state & 1;
    int a = db_feedback(state, couple);
    return 2 * (a ^ a2 ^ a3) + (a ^ a3);
  endfunction

  // Couple value of each radix-4 path under candidate assignment order (0 to 5). Path 0
  // takes 00, path 1 takes 1 + order / 2, and paths 2 and 3 the other two values, swapped
  // for an odd order.
  function automatic int db_try_couple(int order, int path);
    int first = 1 + order / 2;
    int low = (first == 1) ? 2 : 1;
    int high = (first == 3) ? 2 : 3;
    if (path == 0) return 0;
    if (path == 1) return first;
    return ((path == 2) != (order % 2 == 1)) ? low : high;
  endfunction

  // Double-binary state held in each slot, grown from state 0 in slot 0 along the radix-4
  // paths of assignment order. Bit 3 of a slot marks one that the growth never reached.
  typedef logic [NumStates-1:0][3:0] db_slots_t;

  function automatic db_slots_t db_grow(int order);
    db_slots_t state;
    bit grown;
    int next;
    for (int h = 0; h < NumStates; h++) state[h] = 4'b1000;
    state[0] = 4'd0;
    grown = 1'b1;
    while (grown) begin
      grown = 1'b0;
      for (int h = 0; h < NumStates; h++) begin
        for (int path = 0; path < NumPaths; path++) begin
          next = path_end(h, path);
          if (!state[h][3] && state[next][3]) begin
            state[next] = 4'(db_next_state(int'(state[h]), db_try_couple(order, path)));
            grown = 1'b1;
          end
        end
      end
    end
    return state;
  endfunction

  // An assignment is the relabelling when every slot holds a different state and every
  // radix-4 path leads to the slot of the double-binary transition
  function automatic bit db_order_ok(int order);
    db_slots_t state = db_grow(order);
    bit [NumStates-1:0] seen = '0;
    for (int h = 0; h < NumStates; h++) begin
      if (state[h][3]) return 1'b0;
      seen[state[h][2:0]] = 1'b1;
      for (int path = 0; path < NumPaths; path++) begin
        int next = path_end(h, path);
        int expected = db_next_state(int'(state[h]), db_try_couple(order, path));
        if (int'(state[next]) != expected) return 1'b0;
      end
    end
    return &seen;
  endfunction

  // The state relabelling of the code definition: the one assignment of couple values to
  // radix-4 paths under which every slot keeps its binary predecessors
  function automatic int db_order();
    for (int order = 0; order < 6; order++) begin
      if (db_order_ok(order)) return order;
    end
    return -1;
  endfunction

  localparam int DbOrder = db_order();
  localparam db_slots_t DbSlotState = db_grow(DbOrder);

  function automatic int db_path_couple(int path);
    return db_try_couple(DbOrder, path);
  endfunction

  function automatic int db_couple_path(int couple);
    for (int path = 0; path < NumPaths; path++) begin
      if (db_path_couple(path) == couple) return path;
    end
    return 0;
  endfunction

  function automatic int db_slot_state(int slot);
    int state = 0;
    for (int h = 0; h < NumStates; h++) begin
      if (h == slot) state = int'(DbSlotState[h]);
    end
    return state;
  endfunction

  function automatic int db_state_slot(int state);
    int slot = 0;
    for (int h = 0; h < NumStates; h++) begin
      if (int'(DbSlotState[h]) == state) slot = h;
    end
    return slot;
  endfunction

  // Double-binary branch index 4*xy + 2*Y + W of radix-4 path path from slot start
  function automatic int db_path_branch(int start, int path);
    int couple = db_path_couple(path);
    return 4 * couple + db_redundancy(db_slot_state(start), couple);
  endfunction

  // Double-binary branch metrics gamma(xy, Y, W) = G(xy) + (Y == 0 ? LY : 0) + (W == 0 ? LW : 0)
  function automatic branch_vec_t db_branch_metrics(sym_vec_t sym, logic [1:0][LlrWidth-1:0] par);
    branch_vec_t branch;
    metric_t [3:0] redundancy;
    for (int yw = 0; yw < 4; yw++) begin
      redundancy[yw] = '0;
      if (yw[1] == 1'b0) redundancy[yw] += metric_t'(signed'(par[0]));
      if (yw[0] == 1'b0) redundancy[yw] += metric_t'(signed'(par[1]));
    end
    for (int b = 0; b < NumBranches; b++) begin
      branch[b] = metric_t'(signed'(sym[b[3:2]])) + redundancy[b[1:0]];
    end
    return branch;
  endfunction

  // Radix-4 path from start whose two parity bits are c1 c2. The bits of each step follow
  // its input bit one to one, so every start state has one path per parity group.
  function automatic int parity_path(int start, int parities);
    for (int path = 0; path < NumPaths; path++) begin
      int u1 = (path >>> 1) & 1;
      int u2 = path & 1;
      int c1 = parity(start, u1);
      int c2 = parity(next_state(start, u1), u2);
      if (2 * c1 + c2 == parities) return path;
    end
    return 0;
  endfunction

  // Double-binary branch 4*state + xy, natural states, that is leaf leaf of redundancy
  // group 2*Y + W. A group holds eight branches, two from each of four states.
  function automatic int db_redundancy_branch(int redundancy, int leaf);
    int count = 0;
    for (int branch = 0; branch < 4 * NumStates; branch++) begin
      if (db_redundancy(branch / 4, branch % 4) == redundancy) begin
        if (count == leaf) return branch;
        count++;
      end
    end
    return 0;
  endfunction

endpackage

// Oldest candidate in fetch order, from the scheduler's age matrix
module wk_sched_pick
  import wk_pkg::*;
(
    input  logic [  NumCtx-1:0]             candidates,
    input  logic [  NumCtx-1:0][NumCtx-1:0] older,
    output logic                            valid,
    output logic [CtxWidth-1:0]             pick
);
  // Context i wins when no older context is a candidate
  always_comb begin
    valid = 1'b0;
    pick  = '0;
    for (int i = 0; i < NumCtx; i++) begin
      logic oldest;
      oldest = candidates[i];
      for (int j = 0; j < NumCtx; j++) begin
        if (older[j][i] && candidates[j]) oldest = 1'b0;
      end
      if (oldest) begin
        valid = 1'b1;
        pick  = CtxWidth'(unsigned'(i));
      end
    end
  end
endmodule

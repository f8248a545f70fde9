// Round-robin arbiter, the last winner goes to the back
module wk_dma_rr_arb #(
    parameter  int Requesters = 4,
    localparam int IndexWidth = (Requesters > 1) ? $clog2(Requesters) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [Requesters-1:0] request,
    input  logic                  advance,
    output logic                  grant_valid,
    output logic [IndexWidth-1:0] grant_index
);
  logic [IndexWidth-1:0] last_winner;

  // Search from the one after the last winner
  always_comb begin
    grant_valid = 1'b0;
    grant_index = '0;
    for (int offset = Requesters; offset >= 1; offset--) begin
      int candidate;
      candidate = int'(last_winner) + offset;
      if (candidate >= Requesters) begin
        candidate = candidate - Requesters;
      end
      if (request[IndexWidth'(unsigned'(candidate))]) begin
        grant_valid = 1'b1;
        grant_index = IndexWidth'(unsigned'(candidate));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_winner <= IndexWidth'(Requesters - 1);
    end else if (advance && grant_valid) begin
      last_winner <= grant_index;
    end
  end
endmodule

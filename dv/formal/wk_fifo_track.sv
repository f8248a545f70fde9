// Two marked tokens and a fill level, tracked beside a wk_fifo
module wk_fifo_track #(
    parameter  int Width      = 3,
    parameter  int Depth      = 2,
    localparam int CountWidth = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push_valid,
    input logic push_ready,
    input logic [Width-1:0] push_data,
    input logic pop_valid,
    input logic pop_ready,
    input logic [Width-1:0] first_tag,
    input logic [Width-1:0] second_tag,

    output logic push,
    output logic pop,
    output logic [CountWidth-1:0] model_count,
    output logic [1:0] first_state,
    output logic [CountWidth-1:0] first_ahead,
    output logic [1:0] second_state,
    output logic [CountWidth-1:0] second_ahead
);
  localparam logic [1:0] TokenWaiting = 2'd0;
  localparam logic [1:0] TokenInside = 2'd1;
  localparam logic [1:0] TokenGone = 2'd2;

  logic clear;

  assign push  = push_valid && push_ready;
  assign pop   = pop_valid && pop_ready;
  assign clear = !rst_n || flush;

  // Fill level from the handshakes alone
  always_ff @(posedge clk) begin
    if (clear) begin
      model_count <= '0;
    end else begin
      model_count <= model_count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // A token enters with the entries ahead of it and leaves from the head.
  // Reset and flush start both tokens afresh, so a stale copy that comes out
  // after a flush counts as invented.
  always_ff @(posedge clk) begin
    if (clear) begin
      first_state  <= TokenWaiting;
      second_state <= TokenWaiting;
      first_ahead  <= '0;
      second_ahead <= '0;
    end else begin
      if (first_state == TokenWaiting && push && push_data == first_tag) begin
        first_state <= TokenInside;
        first_ahead <= model_count - CountWidth'(pop);
      end else if (first_state == TokenInside && pop) begin
        if (first_ahead == '0) begin
          first_state <= TokenGone;
        end else begin
          first_ahead <= first_ahead - 1'b1;
        end
      end

      if (second_state == TokenWaiting && push && push_data == second_tag) begin
        second_state <= TokenInside;
        second_ahead <= model_count - CountWidth'(pop);
      end else if (second_state == TokenInside && pop) begin
        if (second_ahead == '0) begin
          second_state <= TokenGone;
        end else begin
          second_ahead <= second_ahead - 1'b1;
        end
      end
    end
  end
endmodule

// Proof wrapper of wk_fifo: two symbolic tokens, fill level and full refusal
module wk_fifo_formal #(
    parameter  int Depth = 2,
    localparam int Width = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             push_valid,
    input logic [Width-1:0] push_data,
    input logic             pop_ready
);
  localparam int CountWidth = $clog2(Depth + 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);
  localparam logic [1:0] TokenWaiting = 2'd0;
  localparam logic [1:0] TokenInside = 2'd1;

  logic push_ready;
  logic pop_valid;
  logic [Width-1:0] pop_data;
  logic [CountWidth-1:0] count;

  logic push;
  logic pop;
  logic [CountWidth-1:0] model_count;
  logic [1:0] first_state;
  logic [CountWidth-1:0] first_ahead;
  logic [1:0] second_state;
  logic [CountWidth-1:0] second_ahead;

  // The solver picks the tags in the first state and keeps them
  logic [Width-1:0] first_tag;
  logic [Width-1:0] second_tag;
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init       <= 1'b0;
    first_tag  <= first_tag;
    second_tag <= second_tag;
  end

  wk_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  wk_fifo_track #(
      .Width(Width),
      .Depth(Depth)
  ) u_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .push_valid  (push_valid),
      .push_ready  (push_ready),
      .push_data   (push_data),
      .pop_valid   (pop_valid),
      .pop_ready   (pop_ready),
      .first_tag   (first_tag),
      .second_tag  (second_tag),
      .push        (push),
      .pop         (pop),
      .model_count (model_count),
      .first_state (first_state),
      .first_ahead (first_ahead),
      .second_state(second_state),
      .second_ahead(second_ahead)
  );

  // Environment
  always_comb begin
    if (init) begin
      assume (!rst_n);
    end
    assume (first_tag != second_tag);
    if (push && push_data == first_tag) begin
      assume (first_state == TokenWaiting);
    end
    if (push && push_data == second_tag) begin
      assume (second_state == TokenWaiting && first_state != TokenWaiting);
    end
  end

  // Properties
  always_comb begin
    if (!init && rst_n) begin
      assert (count == model_count);
      assert (model_count <= FullCount);
      assert (pop_valid == (model_count != '0));
      assert (push_ready == (model_count != FullCount));
      if (first_state == TokenInside) begin
        assert (first_ahead < model_count);
      end
      if (second_state == TokenInside) begin
        assert (second_ahead < model_count);
      end
      if (first_state == TokenInside && second_state == TokenInside) begin
        assert (first_ahead < second_ahead);
      end
      if (pop_valid && first_state == TokenInside && first_ahead == '0) begin
        assert (pop_data == first_tag);
      end
      if (pop_valid && second_state == TokenInside && second_ahead == '0) begin
        assert (pop_data == second_tag);
      end
      if (pop && pop_data == first_tag) begin
        assert (first_state == TokenInside && first_ahead == '0);
      end
      if (pop && pop_data == second_tag) begin
        assert (second_state == TokenInside && second_ahead == '0);
      end
    end
  end

  // Reachability
  always_comb begin
    if (!init && rst_n) begin
      cover (pop && pop_data == second_tag && !push_ready);
      cover (push_valid && !push_ready && !pop_ready && first_state == TokenInside);
      cover (pop && pop_data == second_tag && flush);
    end
  end
endmodule

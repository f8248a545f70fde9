// Token order, fill level and full refusal of wk_fifo, bound to it
module wk_fifo_sva #(
    parameter  int               Width      = 4,
    parameter  int               Depth      = 2,
    parameter  logic [Width-1:0] FirstTag   = '0,
    parameter  logic [Width-1:0] SecondTag  = '1,
    localparam int               CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  push_valid,
    input logic                  push_ready,
    input logic [     Width-1:0] push_data,
    input logic                  pop_valid,
    input logic                  pop_ready,
    input logic [     Width-1:0] pop_data,
    input logic [CountWidth-1:0] count
);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);
  localparam logic [1:0] TokenInside = 2'd1;

  logic push;
  logic pop;
  logic [CountWidth-1:0] model_count;
  logic [1:0] first_state;
  logic [CountWidth-1:0] first_ahead;
  logic [1:0] second_state;
  logic [CountWidth-1:0] second_ahead;
  logic first_inside;
  logic second_inside;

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
      .first_tag   (FirstTag),
      .second_tag  (SecondTag),
      .push        (push),
      .pop         (pop),
      .model_count (model_count),
      .first_state (first_state),
      .first_ahead (first_ahead),
      .second_state(second_state),
      .second_ahead(second_ahead)
  );

  assign first_inside  = (first_state == TokenInside);
  assign second_inside = (second_state == TokenInside);

  // Fill level
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count)
  else $error("count %0d, contents %0d", count, model_count);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) model_count <= FullCount)
  else $error("more entries than Depth");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (model_count != '0))
  else $error("pop_valid does not match the contents");

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (model_count != FullCount))
  else $error("push_ready does not match the contents");

  // Tokens stay inside and in order
  a_first_inside :
  assert property (@(posedge clk) disable iff (!rst_n) first_inside |-> first_ahead < model_count)
  else $error("first token outside the contents");

  a_second_inside :
  assert property (@(posedge clk) disable iff (!rst_n) second_inside |-> second_ahead < model_count)
  else $error("second token outside the contents");

  a_token_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_inside && second_inside |-> first_ahead < second_ahead)
  else $error("tokens out of order");

  // Nothing lost at the head, nothing duplicated or invented
  a_first_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && first_inside && first_ahead == '0 |-> pop_data == FirstTag)
  else $error("first token lost");

  a_second_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && second_inside && second_ahead == '0 |-> pop_data == SecondTag)
  else $error("second token lost");

  a_first_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && pop_data == FirstTag |-> first_inside && first_ahead == '0)
  else $error("first token popped out of place or twice");

  a_second_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && pop_data == SecondTag |-> second_inside && second_ahead == '0)
  else $error("second token popped out of place or twice");
endmodule

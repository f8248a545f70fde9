// Start positions of the interleaved read walk when a segment holds one sub-window
module wk_il_setup_starts
  import wk_pkg::*;
#(
    parameter  int NumSiso  = 8,
    localparam int SegWidth = (NumSiso > 1) ? $clog2(NumSiso) : 1,
    localparam int OffWidth = $clog2(KMax / NumSiso),
    localparam int PosWidth = SegWidth + OffWidth
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic db,
    input logic [KWidth-1:0] k,
    input il_entry_t entry
);
  logic ready;
  logic [PosWidth-1:0] top_start;
  logic [PosWidth-1:0] last_start;
  logic reset_seen = 1'b0;

  wk_il_setup #(
      .NumSiso(NumSiso)
  ) u_setup (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .db              (db),
      .k               (k),
      .entry           (entry),
      .ready           (ready),
      .step_up         (),
      .step_down       (),
      .sub_step        (),
      .top_start       (top_start),
      .last_start      (last_start),
      .even_add        (),
      .odd_add         (),
      .rotation        (),
      .plain_step_up   (),
      .plain_step_down (),
      .plain_sub_step  (),
      .plain_top_start (),
      .plain_last_start(),
      .plain_even_add  (),
      .plain_odd_add   ()
  );

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Segments of 32 positions (16 pairs, or 32 couples with k = N), so the walk's half
  // length equals its sub-window, and any legal P
  always_comb begin
    if (!reset_seen) assume (!rst_n);
    if (start) assume (k == KWidth'(32 * NumSiso) && entry.p >= 1 && KWidth'(entry.p) < k);
    if (reset_seen && rst_n && ready) assert (top_start == last_start);
  end
endmodule

// Soft-output writer invariants: request and beat handshakes, the stop rule and the queue
module wk_rr_soft_checker
  import wk_pkg::*;
#(
    parameter int QueueBytes = 64,
    parameter int FillWidth  = 7
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pending,
    input logic                 stopping,
    input logic                 abort,
    input logic [FillWidth-1:0] fill,
    input logic                 pop,
    input logic [FillWidth-1:0] word_bytes,

    wk_dma_wr_if.client dma,
    input logic [AddrWidth-1:0] req_addr,
    input logic [XferLenWidth-1:0] req_len,
    input logic [BeatCountWidth-1:0] dat_count
);
  // Queue bounds
  a_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= FillWidth'(QueueBytes));

  a_pop_present :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> word_bytes <= fill);

  // A request goes only to an idle client, and is held with its payload until taken,
  // unless an early end withdraws it
  a_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dma.req_valid |-> !dma.busy);

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma.req_valid && !dma.req_ready && !stopping && !abort |=> dma.req_valid && $stable(
      req_addr
  ) && $stable(
      req_len
  ));

  a_req_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma.req_valid && !dma.req_ready ##1 !dma.req_valid |-> $past(
      stopping || abort
  ));

  // Beats: held until taken, full but for the last of a piece, only inside a request
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma.dat_valid && !dma.dat_ready && !stopping && !abort |=> dma.dat_valid && $stable(
      dat_count
  ));

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma.dat_valid |-> dat_count != '0 && dat_count <= BeatCountWidth'(BeatBytes));

  a_beat_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma.dat_valid && !dma.dat_last |-> dat_count == BeatCountWidth'(BeatBytes));

  a_beat_in_request :
  assert property (@(posedge clk) disable iff (!rst_n) dma.dat_valid |-> dma.busy && pending);

  // Stop rule: no beat on offer while stopped or after an error, and a stop only on a
  // request that the client runs
  a_no_beat_at_stop :
  assert property (@(posedge clk) disable iff (!rst_n) dma.stop |-> !dma.dat_valid);

  a_no_beat_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) dma.error |=> !dma.dat_valid);

  a_stop_in_request :
  assert property (@(posedge clk) disable iff (!rst_n) dma.stop |-> dma.busy || dma.done);

  a_abort_in_request :
  assert property (@(posedge clk) disable iff (!rst_n) dma.abort |-> !dma.req_valid);

  // Every byte of a request is handed over before its last beat
  logic [XferLenWidth-1:0] handed;
  always_ff @(posedge clk) begin
    if (!rst_n || (dma.req_valid && dma.req_ready)) handed <= '0;
    else if (dma.dat_valid && dma.dat_ready) handed <= handed + XferLenWidth'(dat_count);
  end

  a_piece_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma.dat_valid && dma.dat_ready && dma.dat_last |->
      handed + XferLenWidth'(dat_count) == req_len);
endmodule

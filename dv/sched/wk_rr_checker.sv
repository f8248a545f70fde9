// Rate recovery invariants: byte queue bounds, store halves, request and done rules
module wk_rr_checker
  import wk_pkg::*;
#(
    parameter int QueueBytes = 64,
    parameter int QueueCountWidth = 7,
    parameter int CountWidth = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       idle,
    input logic [QueueCountWidth-1:0] queue_count,
    input logic                       chunk_valid,
    input logic [     CountWidth-1:0] chunk_take,
    input logic                       chunk_group_last,
    input logic                       chunk_buf,
    input logic                       walk_advance,
    input logic                       walk_in_tail,
    input logic                       walk_fill_buf,
    input logic [                1:0] buf_claimed,
    input logic                       req_valid,
    input logic                       req_ready,
    input logic [      AddrWidth-1:0] req_addr,
    input logic [   XferLenWidth-1:0] req_len,
    input logic                       load_done,
    input logic                       llr_valid,
    input logic                       tail_valid
);
  // The queue never overflows, and a chunk takes only bytes that are there
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count <= QueueCountWidth'(unsigned'(QueueBytes)));

  a_take_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_valid |-> QueueCountWidth'(chunk_take) <= queue_count);

  // A store half is filled only while it is not claimed by an earlier group
  a_fill_free_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_advance && !walk_in_tail |-> !buf_claimed[walk_fill_buf]);

  a_claim_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_valid && chunk_group_last |-> !buf_claimed[chunk_buf]);

  // Request held with a stable payload until it is taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_len
  ));

  // Done is a pulse, and nothing is written while no load runs
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |=> !load_done);

  a_quiet_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !llr_valid && !tail_valid);
endmodule

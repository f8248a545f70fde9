// Byte queue invariants of the rate recovery unit's LLR source
module wk_rr_combine_checker
  import wk_pkg::*;
#(
    parameter int QueueBytes = 64,
    parameter int QueueCountWidth = 7,
    parameter int CountWidth = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [QueueCountWidth-1:0] queue_count,
    input logic                       chunk_valid,
    input logic [     CountWidth-1:0] chunk_take,
    input logic                       readout,
    input logic                       combine,
    input logic                       running,
    input logic [QueueCountWidth-1:0] rec_count,
    input logic                       rec_take,
    input logic [     CountWidth-1:0] chunk_npos,
    input logic                       rec_valid,
    input logic                       rec_ready
);
  // The queue never overflows, and a chunk takes only bytes that are there
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count <= QueueCountWidth'(unsigned'(QueueBytes)));

  a_take_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_valid |-> QueueCountWidth'(chunk_take) <= queue_count);

  // Record bytes: bounded queue, taken only when there, accepted only in the walk of a
  // combining load
  a_rec_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_count <= QueueCountWidth'(unsigned'(QueueBytes)));

  a_rec_take_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_take |-> QueueCountWidth'(chunk_npos) <= rec_count);

  a_rec_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec_ready |-> running && combine && !readout);
endmodule

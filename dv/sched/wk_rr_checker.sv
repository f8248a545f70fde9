// Rate recovery invariants: store halves, request and done rules
module wk_rr_checker
  import wk_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    idle,
    input logic                    chunk_valid,
    input logic                    chunk_group_last,
    input logic                    chunk_buf,
    input logic                    walk_advance,
    input logic                    walk_in_tail,
    input logic                    walk_fill_buf,
    input logic [             1:0] buf_claimed,
    input logic                    req_valid,
    input logic                    req_ready,
    input logic [   AddrWidth-1:0] req_addr,
    input logic [XferLenWidth-1:0] req_len,
    input logic                    req_busy,
    input logic                    req_beat,
    input logic                    req_abort,
    input logic                    load_stopped,
    input logic                    waiting,
    input logic                    load_done,
    input logic                    llr_valid,
    input logic                    tail_valid,
    input logic                    no_tail,

    // Combining and read-out
    input logic       readout,
    input logic       running,
    input logic [1:0] half_full,
    input logic       load_start_ready,
    input logic       ro_valid,
    input logic       ro_ready,
    input logic       ro_done,
    input logic       wb_valid,
    input logic       wb_ready,
    input logic       wb_last,
    input logic       rb_valid
);
  // A store half is filled only while it is not claimed by an earlier group
  a_fill_free_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_advance && !walk_in_tail |-> !buf_claimed[walk_fill_buf]);

  a_claim_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_valid && chunk_group_last |-> !buf_claimed[chunk_buf]);

  // Request held with a stable payload until it is taken, or withdrawn by an abort
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready && !req_abort |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_len
  ));

  // A withdrawn request belongs to a load that was aborted or failed its record read
  a_req_withdraw_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready ##1 !req_valid |-> $past(
      req_abort
  ) && load_stopped);

  // The LLR read is offered only to an idle client, so a refusal means both AXI IDs are
  // retired, and the load's window counts it in the next cycle
  a_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !req_busy);

  a_refused_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && !readout && req_valid && !req_ready && !req_beat |=> waiting);

  // Done is a pulse, and nothing is written while no load runs
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |=> !load_done);

  a_quiet_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !llr_valid && !tail_valid);

  // A double-binary job has no tail: its walk never enters the tail and writes no tail LLR
  a_no_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      no_tail && !idle |-> !walk_in_tail && !tail_valid);

  // A read-out writes no LLR and ends no load, and walks only filled halves
  a_readout_no_writes :
  assert property (@(posedge clk) disable iff (!rst_n) readout |-> !llr_valid && !tail_valid);

  a_readout_no_load_done :
  assert property (@(posedge clk) disable iff (!rst_n) readout |-> !load_done);

  a_readout_filled_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      readout && walk_advance && !walk_in_tail |-> half_full[walk_fill_buf]);

  a_load_reads_no_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) !readout |-> !rb_valid);

  // A pending read-out goes first, and its stream belongs to a read-out
  a_readout_first :
  assert property (@(posedge clk) disable iff (!rst_n) load_start_ready |-> !ro_valid);

  a_ro_taken_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ro_valid && ro_ready |-> idle);

  a_ro_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ro_done |=> !ro_done);

  a_word_in_readout :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> readout && !idle);

  a_last_word_before_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid && wb_ready && wb_last |-> !ro_done);
endmodule

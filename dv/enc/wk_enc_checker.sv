// Handshake, FIFO and ownership rules of the encoder, read only
module wk_enc_checker
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                 start_valid,
    input logic                                 start_ready,
    input logic                                 result_valid,
    input logic                                 result_ready,
    input logic    [CtxWidth-1:0]               result_ctx,
    input status_e                              result_status,
    input logic                                 abort_pending,
    input logic    [CtxWidth-1:0]               abort_ctx,
    input logic                                 abort_done,
    input logic    [         1:0]               slot_busy,
    input logic    [         1:0][CtxWidth-1:0] slot_ctx,
    input logic    [         1:0]               slot_ended,
    input logic                                 result_slot,
    input logic                                 head,

    input logic load_busy,
    input logic load_slot,
    input logic load_stop,
    input logic load_waiting,
    input logic pay_axi_beat,
    input logic perm_busy,
    input logic perm_slot,
    input logic match_busy,
    input logic match_slot,
    input logic match_stop,
    input logic match_waiting,
    input logic enc_axi_beat,
    input logic [1:0] slot_waiting,
    input logic [1:0] slot_queued,

    input logic match_db,
    input logic match_issue,
    input logic match_store_re,

    input logic piece_push,
    input logic piece_push_ready,
    input logic [8:0] pack_fill,

    input logic pay_req_valid,
    input logic pay_req_ready,
    input logic pay_busy,
    input logic enc_req_valid,
    input logic enc_req_ready,
    input logic enc_busy,
    input logic enc_dat_valid,
    input logic enc_dat_ready
);
  int failures = 0;

  // Offers hold until taken, except that a stop withdraws an engine request
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_ready && !abort_pending |=> result_valid && $stable(
      result_ctx
  ) && $stable(
      result_status
  ))
  else begin
    failures++;
    $error("encoder result withdrawn or changed without an abort");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      pay_req_valid && !pay_req_ready && !load_stop |=> pay_req_valid)
  else begin
    failures++;
    $error("payload read request withdrawn without a stop");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_req_valid && !enc_req_ready && !match_stop |=> enc_req_valid)
  else begin
    failures++;
    $error("encoded write request withdrawn without a stop");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_dat_valid && !enc_dat_ready && !abort_pending |=> enc_dat_valid)
  else begin
    failures++;
    $error("encoded write beat withdrawn");
  end

  // Start, abort and the slots
  assert property (@(posedge clk) disable iff (!rst_n) start_ready |-> !(&slot_busy))
  else begin
    failures++;
    $error("encoder takes a job with both payload buffers held");
  end
  assert property (@(posedge clk) disable iff (!rst_n) &slot_busy |-> slot_ctx[0] != slot_ctx[1])
  else begin
    failures++;
    $error("one context in both payload buffers");
  end
  assert property (@(posedge clk) disable iff (!rst_n) abort_done |=> !abort_done)
  else begin
    failures++;
    $error("abort done longer than a pulse");
  end
  assert property (@(posedge clk) disable iff (!rst_n) abort_done |-> !(slot_busy[0]
      && slot_ctx[0] == abort_ctx) && !(slot_busy[1] && slot_ctx[1] == abort_ctx))
  else begin
    failures++;
    $error("abort done while a payload buffer holds the job");
  end

  // Each buffer's result goes out as its job ends. A finished buffer waits only
  // while the other buffer's result is on offer, and goes out in the cycle after
  // the port takes that one.
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == (|slot_ended)
      && (!result_valid || slot_ended[result_slot]))
  else begin
    failures++;
    $error("encoder result port out of step with the finished payload buffers");
  end
  for (genvar s = 0; s < 2; s++) begin : g_result
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_ended[s] && result_slot != 1'(s) && result_valid && result_ready && !abort_pending
        |=> (result_valid && result_slot == 1'(s)) || abort_pending)
    else begin
      failures++;
      $error("payload buffer %0d kept waiting after the other buffer's result was taken", s);
    end
  end

  // The head names the oldest job, so it is held whenever either buffer is
  assert property (@(posedge clk) disable iff (!rst_n) (|slot_busy) |-> slot_busy[head])
  else begin
    failures++;
    $error("oldest payload buffer pointer on an empty buffer");
  end

  // Every engine works for a held buffer, and no two engines for one buffer
  assert property (@(posedge clk) disable iff (!rst_n)
      (!load_busy || slot_busy[load_slot]) && (!perm_busy || slot_busy[perm_slot])
      && (!match_busy || slot_busy[match_slot]))
  else begin
    failures++;
    $error("encoder engine works for an empty payload buffer");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_busy && perm_busy && load_slot == perm_slot)
      && !(load_busy && match_busy && load_slot == match_slot)
      && !(perm_busy && match_busy && perm_slot == match_slot))
  else begin
    failures++;
    $error("two encoder engines on one payload buffer");
  end

  // Each engine offers its request only to an idle client, so a job never waits at a client
  // behind the other buffer's request, and a refusal means both AXI IDs are retired
  assert property (@(posedge clk) disable iff (!rst_n) pay_req_valid |-> !pay_busy)
  else begin
    failures++;
    $error("payload read offered while the client holds a request");
  end
  assert property (@(posedge clk) disable iff (!rst_n) enc_req_valid |-> !enc_busy)
  else begin
    failures++;
    $error("encoded write offered while the client holds a request");
  end

  // A stop leaves no request on offer, taken or not
  assert property (@(posedge clk) disable iff (!rst_n) load_busy && load_stop |=> !pay_req_valid)
  else begin
    failures++;
    $error("payload read request left on offer after a stop");
  end
  assert property (@(posedge clk) disable iff (!rst_n) match_busy && match_stop |=> !enc_req_valid)
  else begin
    failures++;
    $error("encoded write request left on offer after a stop");
  end

  // A refused request counts in the job's window from the next cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      load_busy && !load_stop && pay_req_valid && !pay_req_ready && !pay_axi_beat |=> load_waiting)
  else begin
    failures++;
    $error("refused payload read not counted");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      match_busy && !match_stop && enc_req_valid && !enc_req_ready && !enc_axi_beat
      |=> match_waiting)
  else begin
    failures++;
    $error("refused encoded write not counted");
  end

  // A buffer's window counts only for an engine that took its own job, so a job queued
  // behind the other buffer's job on the payload read or the encoded write is paused
  for (genvar s = 0; s < 2; s++) begin : g_paused
    assert property (@(posedge clk) disable iff (!rst_n) slot_waiting[s] |->
        !slot_queued[s] && (load_slot == 1'(s) || match_slot == 1'(s)))
    else begin
      failures++;
      $error("payload buffer %0d counts a wait for an engine held by the other buffer", s);
    end
  end

  // A double-binary circular buffer has no tail region
  assert property (@(posedge clk) disable iff (!rst_n)
      match_busy && match_db && match_issue |-> match_store_re)
  else begin
    failures++;
    $error("double-binary rate matching reads the tail region");
  end

  // Piece FIFO and packer
  assert property (@(posedge clk) disable iff (!rst_n) piece_push |-> piece_push_ready)
  else begin
    failures++;
    $error("rate matching piece pushed into a full FIFO");
  end
  assert property (@(posedge clk) disable iff (!rst_n) pack_fill < 9'd256)
  else begin
    failures++;
    $error("packer holds a whole beat of bits");
  end
endmodule

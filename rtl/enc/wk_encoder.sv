// Turbo encoder with two payload buffers. A job moves through three engines in
// start order: the load (payload read, CRC-24 and encoder 1), encoder 2 on the
// interleaved block, and rate matching with the output write. Each engine
// serves one buffer at a time, so the next job loads while the current one is
// encoded and written. Each buffer offers its result as soon as its job ends,
// so a failed job does not wait for an older one in the other buffer.
//
// A double-binary job runs both encoders from state 0, and each engine reports
// the circulation state Sc of its encoder. Rate matching then adds the
// zero-input response of Sc to Y and W as it reads them, which equals encoding
// from Sc and takes no second pass over the block.
module wk_encoder
  import wk_pkg::*;
  import wk_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    wk_enc_if.unit      enc,
    wk_dma_rd_if.client pay_rd,
    wk_dma_wr_if.client enc_wr
);
  localparam int NumSlots = 2;

  typedef enum logic [2:0] {
    SlotIdle,
    SlotLoadWait,
    SlotLoad,
    SlotPermWait,
    SlotPerm,
    SlotMatchWait,
    SlotMatch,
    SlotResult
  } slot_state_e;

  slot_state_e [NumSlots-1:0] slot_state;
  job_t [NumSlots-1:0] slot_job;
  logic [NumSlots-1:0][TailHalfBits-1:0] slot_tail1;
  logic [NumSlots-1:0][TailHalfBits-1:0] slot_tail2;
  logic [NumSlots-1:0][RscStateWidth-1:0] slot_circ1;
  logic [NumSlots-1:0][RscStateWidth-1:0] slot_circ2;
  status_e [NumSlots-1:0] slot_status;
  phase_e [NumSlots-1:0] slot_detail;
  logic head;
  logic alive;

  // Start and abort
  logic start_fire;
  logic start_slot;
  logic abort_pending;
  logic [CtxWidth-1:0] abort_ctx;
  logic [NumSlots-1:0] slot_hit;
  logic [NumSlots-1:0] slot_free;
  logic [NumSlots-1:0] slot_ended;
  logic result_slot;
  logic result_fire;
  logic offer_hold;
  logic offer_slot;

  // Engines
  logic load_start;
  logic load_pick;
  logic load_stop;
  logic load_busy;
  logic load_slot;
  logic load_done;
  logic load_error;
  logic [TailHalfBits-1:0] load_tail;
  logic [RscStateWidth-1:0] load_circ;
  logic load_waiting;
  logic load_we;
  logic [ByteRowWidth-1:0] load_index;
  logic load_last_row;
  logic [Lanes-1:0] load_bits;
  logic [Lanes-1:0] load_parity;

  logic perm_start;
  logic perm_pick;
  logic perm_stop;
  logic perm_busy;
  logic perm_slot;
  logic perm_done;
  logic [TailHalfBits-1:0] perm_tail;
  logic [RscStateWidth-1:0] perm_circ;
  logic perm_re;
  logic [Lanes-1:0][ByteRowWidth-1:0] perm_addr;
  logic [Lanes-1:0] perm_bits;
  logic perm_we;
  logic [ByteRowWidth-1:0] perm_index;
  logic perm_last_row;
  logic [Lanes-1:0] perm_parity;

  logic match_start;
  logic match_pick;
  logic match_stop;
  logic match_busy;
  logic match_slot;
  logic match_done;
  logic match_error;
  logic match_waiting;
  logic match_re;
  logic [1:0][StreamAddrWidth-1:0] match_addr;
  logic [1:0][GroupBits-1:0] match_sys;
  logic [1:0][GroupBits-1:0] match_par1;
  logic [1:0][GroupBits-1:0] match_par2;

  // Oldest waiting slot for an engine
  function automatic logic pick_slot(input logic [NumSlots-1:0] want, input logic oldest);
    return want[oldest] ? oldest : !oldest;
  endfunction

  logic [NumSlots-1:0] want_load;
  logic [NumSlots-1:0] want_perm;
  logic [NumSlots-1:0] want_match;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      want_load[s] = (slot_state[s] == SlotLoadWait);
      want_perm[s] = (slot_state[s] == SlotPermWait);
      want_match[s] = (slot_state[s] == SlotMatchWait);
      slot_hit[s] = abort_pending && (slot_state[s] != SlotIdle) && (slot_job[s].ctx == abort_ctx);
    end
  end

  assign load_pick = pick_slot(want_load, head);
  assign perm_pick = pick_slot(want_perm, head);
  assign match_pick = pick_slot(want_match, head);
  assign load_start = !load_busy && (|want_load) && !slot_hit[load_pick];
  assign perm_start = !perm_busy && (|want_perm) && !slot_hit[perm_pick];
  assign match_start = !match_busy && (|want_match) && !slot_hit[match_pick];
  assign load_stop = load_busy && slot_hit[load_slot];
  assign perm_stop = perm_busy && slot_hit[perm_slot];
  assign match_stop = match_busy && slot_hit[match_slot];

  // Start port
  assign enc.start_ready = alive && !abort_pending
      && ((slot_state[0] == SlotIdle) || (slot_state[1] == SlotIdle));
  assign start_slot = (slot_state[0] == SlotIdle) ? 1'b0 : 1'b1;
  assign start_fire = enc.start_valid && enc.start_ready;

  // Results as each buffer ends
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_ended[s] = (slot_state[s] == SlotResult) && !slot_hit[s];
    end
  end

  // An offer not yet taken stays on the port. Otherwise the older buffer goes
  // first, and the other one follows in the next cycle the port takes a result.
  always_comb begin
    if (offer_hold && slot_ended[offer_slot]) begin
      result_slot = offer_slot;
    end else if (slot_ended[head]) begin
      result_slot = head;
    end else begin
      result_slot = !head;
    end
  end

  assign enc.result_valid = |slot_ended;
  assign enc.result_ctx = slot_job[result_slot].ctx;
  assign enc.result_status = slot_status[result_slot];
  assign enc.result_detail = slot_detail[result_slot];
  assign result_fire = enc.result_valid && enc.result_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_hold <= 1'b0;
      offer_slot <= 1'b0;
    end else begin
      offer_hold <= enc.result_valid && !enc.result_ready;
      offer_slot <= result_slot;
    end
  end

  // A hit slot is let go once no engine works for it
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_free[s] = slot_hit[s]
          && !(load_busy && (load_slot == 1'(s)))
          && !(perm_busy && (perm_slot == 1'(s)))
          && !(match_busy && (match_slot == 1'(s)));
    end
  end

  // Slot states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NumSlots; s++) begin
        slot_state[s] <= SlotIdle;
      end
      head  <= 1'b0;
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
      if (start_fire) begin
        slot_state[start_slot] <= SlotLoadWait;
        if (slot_state[!start_slot] == SlotIdle) begin
          head <= start_slot;
        end
      end

      for (int s = 0; s < NumSlots; s++) begin
        if (slot_free[s]) begin
          slot_state[s] <= SlotIdle;
        end else if (!slot_hit[s]) begin
          case (slot_state[s])
            SlotLoadWait: begin
              if (load_start && (load_pick == 1'(s))) begin
                slot_state[s] <= SlotLoad;
              end
            end
            SlotLoad: begin
              if (load_done && (load_slot == 1'(s))) begin
                slot_state[s] <= load_error ? SlotResult : SlotPermWait;
              end
            end
            SlotPermWait: begin
              if (perm_start && (perm_pick == 1'(s))) begin
                slot_state[s] <= SlotPerm;
              end
            end
            SlotPerm: begin
              if (perm_done && (perm_slot == 1'(s))) begin
                slot_state[s] <= SlotMatchWait;
              end
            end
            SlotMatchWait: begin
              if (match_start && (match_pick == 1'(s))) begin
                slot_state[s] <= SlotMatch;
              end
            end
            SlotMatch: begin
              if (match_done && (match_slot == 1'(s))) begin
                slot_state[s] <= SlotResult;
              end
            end
            SlotResult: begin
              if (result_fire && (result_slot == 1'(s))) begin
                slot_state[s] <= SlotIdle;
              end
            end
            default: begin
            end
          endcase
        end
      end

      // The oldest buffer moves only when the head itself empties
      if ((result_fire && (result_slot == head)) || slot_free[head]) begin
        head <= !head;
      end
    end
  end

  // Job fields and results of each slot
  always_ff @(posedge clk) begin
    if (start_fire) begin
      slot_job[start_slot] <= enc.job;
      slot_status[start_slot] <= StatusOk;
      slot_detail[start_slot] <= PhaseNone;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (load_done && (load_slot == 1'(s))) begin
        slot_tail1[s] <= load_tail;
        slot_circ1[s] <= load_circ;
        if (load_error) begin
          slot_status[s] <= StatusDmaReadError;
          slot_detail[s] <= PhasePayloadRead;
        end
      end
      if (perm_done && (perm_slot == 1'(s))) begin
        slot_tail2[s] <= perm_tail;
        slot_circ2[s] <= perm_circ;
      end
      if (match_done && (match_slot == 1'(s)) && match_error) begin
        slot_status[s] <= StatusDmaWriteError;
        slot_detail[s] <= PhaseEncodedWrite;
      end
    end
  end

  // Abort of one context at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_pending  <= 1'b0;
      enc.abort_done <= 1'b0;
    end else begin
      enc.abort_done <= 1'b0;
      if (!abort_pending) begin
        abort_pending <= enc.abort_valid;
      end else if (slot_hit == '0) begin
        abort_pending  <= 1'b0;
        enc.abort_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!abort_pending && enc.abort_valid) begin
      abort_ctx <= enc.abort_ctx;
    end
  end

  // Slot view for the watchdog
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      enc.slot_busy[s] = (slot_state[s] != SlotIdle);
      enc.slot_ctx[s]  = slot_job[s].ctx;
      case (slot_state[s])
        SlotLoadWait, SlotLoad: enc.slot_phase[s] = PhasePayloadRead;
        SlotMatch, SlotResult: enc.slot_phase[s] = PhaseEncodedWrite;
        default: enc.slot_phase[s] = PhaseEncode;
      endcase
      enc.slot_waiting[s] = ((slot_state[s] == SlotLoad) && load_waiting)
          || ((slot_state[s] == SlotMatch) && match_waiting);
    end
  end

  // Engines
  wk_enc_load u_load (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (load_start),
      .start_slot    (load_pick),
      .start_code    (slot_job[load_pick].code),
      .start_k       (slot_job[load_pick].k),
      .start_addr    (slot_job[load_pick].in_addr),
      .stop          (load_stop),
      .busy          (load_busy),
      .slot          (load_slot),
      .done          (load_done),
      .done_error    (load_error),
      .tail          (load_tail),
      .circ          (load_circ),
      .waiting       (load_waiting),
      .pay_rd        (pay_rd),
      .store_we      (load_we),
      .store_index   (load_index),
      .store_last_row(load_last_row),
      .store_bits    (load_bits),
      .store_parity  (load_parity)
  );

  wk_enc_perm u_perm (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (perm_start),
      .start_slot    (perm_pick),
      .start_code    (slot_job[perm_pick].code),
      .start_k       (slot_job[perm_pick].k),
      .start_entry   (slot_job[perm_pick].entry),
      .stop          (perm_stop),
      .busy          (perm_busy),
      .slot          (perm_slot),
      .done          (perm_done),
      .tail          (perm_tail),
      .circ          (perm_circ),
      .store_re      (perm_re),
      .store_addr    (perm_addr),
      .store_bits    (perm_bits),
      .store_we      (perm_we),
      .store_index   (perm_index),
      .store_last_row(perm_last_row),
      .store_parity  (perm_parity)
  );

  wk_enc_match u_match (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (match_start),
      .start_slot (match_pick),
      .start_code (slot_job[match_pick].code),
      .start_k    (slot_job[match_pick].k),
      .start_e    (slot_job[match_pick].e),
      .start_rv   (slot_job[match_pick].rv),
      .start_addr (slot_job[match_pick].out_addr),
      .start_tail ({slot_tail2[match_pick], slot_tail1[match_pick]}),
      .start_circ1(slot_circ1[match_pick]),
      .start_circ2(slot_circ2[match_pick]),
      .stop       (match_stop),
      .busy       (match_busy),
      .slot       (match_slot),
      .done       (match_done),
      .done_error (match_error),
      .waiting    (match_waiting),
      .store_re   (match_re),
      .store_addr (match_addr),
      .store_sys  (match_sys),
      .store_par1 (match_par1),
      .store_par2 (match_par2),
      .enc_wr     (enc_wr)
  );

  // Stores of both payload buffers
  wk_enc_store u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_we      (load_we),
      .load_slot    (load_slot),
      .load_index   (load_index),
      .load_last_row(load_last_row),
      .load_bits    (load_bits),
      .load_parity  (load_parity),
      .perm_slot    (perm_slot),
      .perm_re      (perm_re),
      .perm_addr    (perm_addr),
      .perm_bits    (perm_bits),
      .perm_we      (perm_we),
      .perm_index   (perm_index),
      .perm_last_row(perm_last_row),
      .perm_parity  (perm_parity),
      .match_re     (match_re),
      .match_addr   (match_addr),
      .match_sys    (match_sys),
      .match_par1   (match_par1),
      .match_par2   (match_par2)
  );
endmodule

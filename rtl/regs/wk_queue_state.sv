// Register page and ring state of one queue. It keeps the ring pointers, the
// queue flags and the interrupt causes, tells the arbiter whether the queue may
// fetch and the completion writer whether its ring has room, and runs the
// queue reset handshake with the scheduler.
module wk_queue_state
  import wk_pkg::*;
#(
    parameter int SlotCountWidth = 3,
    parameter int SlotsPerQueue  = 4
) (
    input logic clk,
    input logic rst_n,

    // Register access, offsets within the page
    input  logic                        wr_sel,
    input  logic [                 7:0] wr_offset,
    input  logic [AxiLiteDataWidth-1:0] wr_data,
    input  logic [AxiLiteDataWidth-1:0] wr_mask,
    input  logic [                 7:0] rd_offset,
    output logic [AxiLiteDataWidth-1:0] rd_data,

    input logic global_enable,

    // Fetch side
    input  logic                      fetch_pop,
    input  logic                      desc_done,
    input  logic                      offer_pending,
    input  logic [SlotCountWidth-1:0] inflight,
    output logic                      eligible,
    output logic                      strict,
    output logic [               7:0] weight,
    output logic [     AddrWidth-1:0] desc_addr,
    output logic [RingIndexWidth-1:0] dq_head,

    // Completion side
    input  logic                 record_written,
    input  logic                 record_error,
    input  logic                 write_busy,
    input  logic                 record_arriving,
    output logic                 cq_ready,
    output logic [AddrWidth-1:0] cq_addr,

    // Queue reset
    output logic qreset_req,
    input  logic qreset_done,
    output logic reset_clear,

    output logic irq
);
  localparam int SizeWidth = RingIndexWidth + 1;
  localparam int DescShift = $clog2(DescBytes);
  localparam int CplShift = $clog2(CplBytes);

  localparam logic [SizeWidth-1:0] SizeMin = 2;
  localparam logic [SizeWidth-1:0] SizeMax = SizeWidth'(unsigned'(RingSizeMax));
  localparam logic [SlotCountWidth-1:0] SlotLimit = SlotCountWidth'(unsigned'(SlotsPerQueue));

  localparam int CauseCount = 0;
  localparam int CauseTimer = 1;
  localparam int CauseError = 2;
  localparam int CauseResetDone = 3;

  // Ring registers
  logic [31:0] dq_base_lo;
  logic [15:0] dq_base_hi;
  logic [SizeWidth-1:0] dq_size;
  logic [RingIndexWidth-1:0] dq_tail;
  logic [31:0] cq_base_lo;
  logic [15:0] cq_base_hi;
  logic [SizeWidth-1:0] cq_size;
  logic [RingIndexWidth-1:0] cq_prod;
  logic [RingIndexWidth-1:0] cq_cons;

  // Priority and coalescing
  logic prio_strict;
  logic [7:0] prio_weight;
  logic [15:0] coal_count;
  logic [23:0] coal_timer;

  // Queue flags
  logic enable;
  logic reset_busy;
  logic reset_acked;
  logic error;
  logic reset_done;
  logic [3:0] int_cause;
  logic [3:0] int_mask;

  logic [AxiLiteDataWidth-1:0] wr_old;
  logic [AxiLiteDataWidth-1:0] wr_word;
  logic [3:0] wr_ones;
  logic dq_size_ok;
  logic cq_size_ok;
  logic active;
  logic config_open;
  logic reset_start;
  logic reset_finish;
  logic [RingIndexWidth-1:0] dq_head_next;

  // DQ_HEAD as firmware sees it moves once a descriptor's bytes are in, so that firmware
  // never rewrites an entry the block has still to read. Offers run on dq_head.
  logic [RingIndexWidth-1:0] dq_consumed;
  logic [RingIndexWidth-1:0] cq_prod_next;
  logic fire_count;
  logic fire_timer;
  logic [3:0] cause_set;
  logic [3:0] cause_clear;
  logic [3:0] int_cause_next;
  logic [3:0] int_mask_next;

  function automatic logic [RingIndexWidth-1:0] ring_next(input logic [RingIndexWidth-1:0] index,
                                                          input logic [SizeWidth-1:0] size);
    logic [SizeWidth-1:0] bumped;
    bumped = SizeWidth'(index) + 1'b1;
    return (bumped >= size) ? '0 : bumped[RingIndexWidth-1:0];
  endfunction

  assign dq_size_ok = (dq_size >= SizeMin) && (dq_size <= SizeMax);
  assign cq_size_ok = (cq_size >= SizeMin) && (cq_size <= SizeMax);
  assign active = enable && dq_size_ok && cq_size_ok && !reset_busy && !error;
  assign config_open = !enable;

  assign dq_head_next = ring_next(dq_head, dq_size);
  assign cq_prod_next = ring_next(cq_prod, cq_size);

  // Fetch eligibility and addresses
  // Jobs in flight hold consecutive ring entries, so a small ring also caps them to keep
  // every in-flight entry number distinct
  assign eligible = global_enable && active && (dq_head != dq_tail) && (inflight < SlotLimit) &&
      (SizeWidth'(inflight) < dq_size);
  assign strict = prio_strict;
  assign weight = prio_weight;
  assign desc_addr = {
    {dq_base_hi, dq_base_lo[31:DescShift]} + (AddrWidth - DescShift)'(dq_head), DescShift'(0)
  };

  // The room check compares against CQ_CONS as it stands in this cycle
  assign cq_ready = cq_size_ok && !error && !reset_busy && !write_busy && (cq_prod_next != cq_cons);
  assign cq_addr = {
    {cq_base_hi, cq_base_lo[31:CplShift]} + (AddrWidth - CplShift)'(cq_prod), CplShift'(0)
  };

  // Queue reset
  assign wr_ones = wr_data[3:0] & wr_mask[3:0];
  assign reset_start = wr_sel && (wr_offset == QrCtrl) && wr_ones[1] && !reset_busy;
  assign reset_finish = reset_busy && reset_acked && !write_busy && !record_arriving;
  assign reset_clear = reset_finish;

  // A fetch already offered must complete, so the request to the scheduler
  // waits until no offer of this queue is pending. The scheduler then flushes
  // that job with the others.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_busy  <= 1'b0;
      reset_acked <= 1'b0;
      qreset_req  <= 1'b0;
    end else if (reset_finish) begin
      reset_busy  <= 1'b0;
      reset_acked <= 1'b0;
      qreset_req  <= 1'b0;
    end else if (reset_start) begin
      reset_busy <= 1'b1;
    end else if (qreset_req && qreset_done) begin
      qreset_req  <= 1'b0;
      reset_acked <= 1'b1;
    end else if (reset_busy && !reset_acked && !offer_pending) begin
      qreset_req <= 1'b1;
    end
  end

  // Ring and queue registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dq_base_lo <= '0;
      dq_base_hi <= '0;
      dq_size <= '0;
      dq_head <= '0;
      dq_consumed <= '0;
      dq_tail <= '0;
      cq_base_lo <= '0;
      cq_base_hi <= '0;
      cq_size <= '0;
      cq_prod <= '0;
      cq_cons <= '0;
      prio_strict <= 1'b0;
      prio_weight <= 8'd1;
      coal_count <= 16'd1;
      coal_timer <= '0;
      enable <= 1'b0;
      error <= 1'b0;
    end else begin
      if (wr_sel) begin
        case (wr_offset)
          QrDqBaseLo: if (config_open) dq_base_lo <= wr_word;
          QrDqBaseHi: if (config_open) dq_base_hi <= wr_word[15:0];
          QrDqSize: if (config_open) dq_size <= wr_word[SizeWidth-1:0];
          QrDqTail: begin
            if (!reset_busy && (SizeWidth'(wr_word[RingIndexWidth-1:0]) < dq_size)) begin
              dq_tail <= wr_word[RingIndexWidth-1:0];
            end
          end
          QrCqBaseLo: if (config_open) cq_base_lo <= wr_word;
          QrCqBaseHi: if (config_open) cq_base_hi <= wr_word[15:0];
          QrCqSize: if (config_open) cq_size <= wr_word[SizeWidth-1:0];
          QrCqCons: begin
            if (!reset_busy && (SizeWidth'(wr_word[RingIndexWidth-1:0]) < cq_size)) begin
              cq_cons <= wr_word[RingIndexWidth-1:0];
            end
          end
          QrPrio: begin
            prio_strict <= wr_word[0];
            prio_weight <= wr_word[15:8];
          end
          QrCoalCount: coal_count <= wr_word[15:0];
          QrCoalTimer: coal_timer <= wr_word[23:0];
          QrCtrl: if (!reset_busy) enable <= wr_word[0];
          default: ;
        endcase
      end

      if (fetch_pop) begin
        dq_head <= dq_head_next;
      end
      if (desc_done) begin
        dq_consumed <= ring_next(dq_consumed, dq_size);
      end
      if (record_written) begin
        cq_prod <= cq_prod_next;
      end
      if (record_error) begin
        error <= 1'b1;
      end

      // Reset clears the pointers last, so it wins over anything above
      if (reset_finish) begin
        dq_head <= '0;
        dq_consumed <= '0;
        dq_tail <= '0;
        cq_prod <= '0;
        cq_cons <= '0;
        enable <= 1'b0;
        error <= 1'b0;
      end
    end
  end

  // Interrupt causes: a cause set in the cycle of its W1C stays set
  wk_irq_coal u_irq_coal (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (reset_finish),
      .record_written(record_written),
      .coal_count    (coal_count),
      .coal_timer    (coal_timer),
      .fire_count    (fire_count),
      .fire_timer    (fire_timer)
  );

  always_comb begin
    cause_set = '0;
    cause_set[CauseCount] = fire_count;
    cause_set[CauseTimer] = fire_timer;
    cause_set[CauseError] = record_error;
    cause_set[CauseResetDone] = reset_finish;
  end

  assign cause_clear = (wr_sel && (wr_offset == QrIntCause)) ? wr_ones : '0;
  assign int_cause_next = (int_cause & ~cause_clear) | cause_set;
  assign int_mask_next = (wr_sel && (wr_offset == QrIntMask)) ? wr_word[3:0] : int_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_cause <= '0;
      int_mask <= '1;
      reset_done <= 1'b0;
      irq <= 1'b0;
    end else begin
      int_cause <= int_cause_next;
      int_mask <= int_mask_next;
      irq <= |(int_cause_next & ~int_mask_next);
      if (reset_finish) begin
        reset_done <= 1'b1;
      end else if (wr_sel && (wr_offset == QrStatus) && wr_ones[2]) begin
        reset_done <= 1'b0;
      end
    end
  end

  // Register words, shared by the read mux and the write merge
  function automatic logic [AxiLiteDataWidth-1:0] page_word(input logic [7:0] offset);
    logic [AxiLiteDataWidth-1:0] word;
    word = '0;
    case (offset)
      QrDqBaseLo: word = dq_base_lo;
      QrDqBaseHi: word[15:0] = dq_base_hi;
      QrDqSize: word[SizeWidth-1:0] = dq_size;
      QrDqHead: word[RingIndexWidth-1:0] = dq_consumed;
      QrDqTail: word[RingIndexWidth-1:0] = dq_tail;
      QrCqBaseLo: word = cq_base_lo;
      QrCqBaseHi: word[15:0] = cq_base_hi;
      QrCqSize: word[SizeWidth-1:0] = cq_size;
      QrCqProd: word[RingIndexWidth-1:0] = cq_prod;
      QrCqCons: word[RingIndexWidth-1:0] = cq_cons;
      QrPrio: begin
        word[0] = prio_strict;
        word[15:8] = prio_weight;
      end
      QrCoalCount: word[15:0] = coal_count;
      QrCoalTimer: word[23:0] = coal_timer;
      QrCtrl: word[1:0] = {reset_busy, enable};
      QrStatus: begin
        word[3:0]  = {reset_busy, reset_done, error, active};
        word[15:8] = 8'(inflight);
      end
      QrIntCause: word[3:0] = int_cause;
      QrIntMask: word[3:0] = int_mask;
      default: ;
    endcase
    return word;
  endfunction

  always_comb begin
    rd_data = page_word(rd_offset);
    wr_old  = page_word(wr_offset);
  end

  assign wr_word = (wr_old & ~wr_mask) | (wr_data & wr_mask);
endmodule

// Soft-output writer against its copy with row M60 applied, both driven by the same inputs
`define SAME(path) (u_gold.path == u_mutant.path)

module wk_rr_soft_miter
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job and early ends
    input logic                    clear,
    input logic                    start,
    input logic                    wraps,
    input logic [   AddrWidth-1:0] wrapped_addr,
    input logic [XferLenWidth-1:0] wrapped_len,
    input logic [   AddrWidth-1:0] unwrapped_addr,
    input logic [XferLenWidth-1:0] unwrapped_len,
    input logic                    halt,
    input logic                    abort,

    // Bytes of the walk
    input logic            in_valid,
    input logic [7:0]      in_keep,
    input logic [7:0][7:0] in_data,
    input logic [1:0]      in_flight,

    // Write client
    input logic req_ready,
    input logic dat_ready,
    input logic done,
    input logic done_error,
    input logic error,
    input logic busy,
    input logic axi_pending,
    input logic axi_beat,
    input logic abandoned
);
  localparam int QueueBytes = 64;
  localparam int BeatWords = 4;
  localparam logic [2:0] SoIdle = 3'd0;

  wk_dma_wr_if dma_gold ();
  wk_dma_wr_if dma_mutant ();

  typedef struct packed {
    logic room;
    logic pending;
    logic handed;
    logic waiting;
    logic error;
    logic req_valid;
    logic [AddrWidth-1:0] req_addr;
    logic [XferLenWidth-1:0] req_len;
    logic dat_valid;
    logic [AxiDataWidth-1:0] dat_data;
    logic [BeatCountWidth-1:0] dat_count;
    logic dat_last;
    logic stop;
    logic abort;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  wk_rr_soft u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .start         (start),
      .wraps         (wraps),
      .wrapped_addr  (wrapped_addr),
      .wrapped_len   (wrapped_len),
      .unwrapped_addr(unwrapped_addr),
      .unwrapped_len (unwrapped_len),
      .halt          (halt),
      .abort         (abort),
      .in_valid      (in_valid),
      .in_keep       (in_keep),
      .in_data       (in_data),
      .in_flight     (in_flight),
      .room          (gold.room),
      .pending       (gold.pending),
      .handed        (gold.handed),
      .waiting       (gold.waiting),
      .error         (gold.error),
      .dma           (dma_gold.client)
  );

  wk_rr_soft_mutant u_mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .start         (start),
      .wraps         (wraps),
      .wrapped_addr  (wrapped_addr),
      .wrapped_len   (wrapped_len),
      .unwrapped_addr(unwrapped_addr),
      .unwrapped_len (unwrapped_len),
      .halt          (halt),
      .abort         (abort),
      .in_valid      (in_valid),
      .in_keep       (in_keep),
      .in_data       (in_data),
      .in_flight     (in_flight),
      .room          (mutant.room),
      .pending       (mutant.pending),
      .handed        (mutant.handed),
      .waiting       (mutant.waiting),
      .error         (mutant.error),
      .dma           (dma_mutant.client)
  );

  // Shared inputs
  assign dma_gold.req_ready = req_ready;
  assign dma_gold.dat_ready = dat_ready;
  assign dma_gold.done = done;
  assign dma_gold.done_error = done_error;
  assign dma_gold.error = error;
  assign dma_gold.busy = busy;
  assign dma_gold.axi_pending = axi_pending;
  assign dma_gold.axi_beat = axi_beat;
  assign dma_gold.abandoned = abandoned;

  assign dma_mutant.req_ready = req_ready;
  assign dma_mutant.dat_ready = dat_ready;
  assign dma_mutant.done = done;
  assign dma_mutant.done_error = done_error;
  assign dma_mutant.error = error;
  assign dma_mutant.busy = busy;
  assign dma_mutant.axi_pending = axi_pending;
  assign dma_mutant.axi_beat = axi_beat;
  assign dma_mutant.abandoned = abandoned;

  // Outputs on the interface
  assign gold.req_valid = dma_gold.req_valid;
  assign gold.req_addr = dma_gold.req_addr;
  assign gold.req_len = dma_gold.req_len;
  assign gold.dat_valid = dma_gold.dat_valid;
  assign gold.dat_data = dma_gold.dat_data;
  assign gold.dat_count = dma_gold.dat_count;
  assign gold.dat_last = dma_gold.dat_last;
  assign gold.stop = dma_gold.stop;
  assign gold.abort = dma_gold.abort;

  assign mutant.req_valid = dma_mutant.req_valid;
  assign mutant.req_addr = dma_mutant.req_addr;
  assign mutant.req_len = dma_mutant.req_len;
  assign mutant.dat_valid = dma_mutant.dat_valid;
  assign mutant.dat_data = dma_mutant.dat_data;
  assign mutant.dat_count = dma_mutant.dat_count;
  assign mutant.dat_last = dma_mutant.dat_last;
  assign mutant.stop = dma_mutant.stop;
  assign mutant.abort = dma_mutant.abort;

  // Every register of the two copies but the halt flag
  logic [QueueBytes-1:0] queue_same;
  logic [BeatWords-1:0] words_same;
  logic same_writer;
  logic same_client;
  logic same_beat;
  logic same_state;

  for (genvar i = 0; i < QueueBytes; i++) begin : g_queue
    assign queue_same[i] = `SAME(queue[i]);
  end

  for (genvar w = 0; w < BeatWords; w++) begin : g_words
    assign words_same[w] = `SAME(acc_words[w]);
  end

  assign same_writer = `SAME(state) && `SAME(second_due) && `SAME(second_addr) &&
      `SAME(second_len) && `SAME(piece_left) && `SAME(wr_ptr) && `SAME(rd_ptr) && `SAME(fill) &&
      `SAME(acc_count) && `SAME(acc_bytes) && `SAME(acc_last) && `SAME(errored);

  assign same_client = (dma_gold.req_valid == dma_mutant.req_valid) &&
      (dma_gold.req_addr == dma_mutant.req_addr) && (dma_gold.req_len == dma_mutant.req_len) &&
      (dma_gold.dat_valid == dma_mutant.dat_valid) && (dma_gold.dat_data == dma_mutant.dat_data);

  assign same_beat = (dma_gold.dat_count == dma_mutant.dat_count) &&
      (dma_gold.dat_last == dma_mutant.dat_last) && (dma_gold.stop == dma_mutant.stop) &&
      (dma_gold.abort == dma_mutant.abort);

  assign same_state = same_writer && same_client && same_beat && (&queue_same) && (&words_same);

  // Both copies power up alike, the halt flag included, and start in reset
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n && same_state && `SAME(halted));
    end
    assert (same_state);
    assert (gold == mutant);
    // The halt flags differ only while idle with no beat offered
    if (!`SAME(halted)) begin
      assert (u_gold.state == SoIdle && !dma_gold.dat_valid);
    end
  end

  // The fault's case: out of reset the flags differ until a start, which clears both
  always_comb begin
    cover (rst_n && start && !`SAME(halted));
  end
endmodule

// Interrupt coalescing of one queue: counts written records and fires on the
// count or on the timer started by the first record of the window
module wk_irq_coal (
    input logic clk,
    input logic rst_n,

    input logic        clear,
    input logic        record_written,
    input logic [15:0] coal_count,
    input logic [23:0] coal_timer,

    output logic fire_count,
    output logic fire_timer
);
  logic [15:0] count;
  logic [15:0] count_next;
  logic [15:0] count_limit;
  logic [23:0] timer;
  logic running;

  assign count_limit = (coal_count == '0) ? 16'd1 : coal_count;
  assign count_next  = count + 16'(record_written);

  assign fire_count  = record_written && (count_next >= count_limit);
  assign fire_timer  = running && (coal_timer != '0) && (timer >= coal_timer);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count   <= '0;
      timer   <= '0;
      running <= 1'b0;
    end else if (fire_count || fire_timer) begin
      count   <= '0;
      timer   <= '0;
      running <= 1'b0;
    end else if (record_written) begin
      count <= count_next;
      if (!running) begin
        running <= (coal_timer != '0);
        timer   <= 24'd1;
      end
    end else if (running) begin
      running <= (coal_timer != '0);
      timer   <= timer + 1'b1;
    end
  end
endmodule

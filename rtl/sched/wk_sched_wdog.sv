// Watchdog window: counts consecutive waiting cycles up to the configured limit
module wk_sched_wdog
  import wk_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 waiting,
    input  logic [WdogWidth-1:0] limit,
    output logic                 expire
);
  logic counting;
  logic [WdogWidth-1:0] count;

  // A limit of zero turns the watchdog off
  assign counting = waiting && (limit != '0);
  assign expire   = counting && (count >= limit - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || !counting) begin
      count <= '0;
    end else begin
      count <= count + 1'b1;
    end
  end
endmodule

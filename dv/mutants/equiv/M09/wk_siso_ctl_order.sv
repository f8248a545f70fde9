// Order of the half-iteration set-ups on the SISO control interface. The iteration control
// part asserts ok and the array part assumes it.
module wk_siso_ctl_order (
    input logic clk,
    input logic rst_n,
    input logic hi_start,
    input logic [3:0] hi_iter,
    input logic hi_interleaved,
    input logic hi_done,
    input logic abort,
    output logic last_valid_q,
    output logic [3:0] last_iter_q,
    output logic last_interleaved_q,
    output logic done_q,
    output logic ok
);
  logic job_first;
  logic [3:0] next_iter;

  assign job_first = (hi_iter == '0) && !hi_interleaved;
  assign next_iter = last_interleaved_q ? last_iter_q + 1'b1 : last_iter_q;

  // Iteration 0 of the natural code may start a job once the last half-iteration is done or
  // dropped, and every other set-up follows a finished one of the same job in order. The
  // hi_done must come in an earlier cycle, because one in the cycle of hi_start already
  // ends the new half-iteration for the iteration control.
  always_comb begin
    ok = 1'b1;
    if (hi_start) begin
      ok = !abort && (last_valid_q ? done_q : job_first);
      if (!job_first) begin
        ok = ok && (hi_iter == next_iter) && (hi_interleaved != last_interleaved_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      last_valid_q <= 1'b0;
      done_q <= 1'b0;
    end else if (hi_start) begin
      last_valid_q <= 1'b1;
      last_iter_q <= hi_iter;
      last_interleaved_q <= hi_interleaved;
      done_q <= hi_done;
    end else if (hi_done) begin
      done_q <= 1'b1;
    end
  end
endmodule

// Boundary unit against its copy with row M09 applied, both driven by the same inputs
module wk_siso_bound_miter
  import wk_siso_pkg::*;
#(
    parameter int NumSiso = 8,
    parameter int WindowWidth = 5
) (
    input logic clk,
    input logic adv,
    input logic setup,
    input logic double_binary,
    input logic code,
    input logic bank,
    input logic first_iter,
    input metric_vec_t tail_beta,
    input logic beta_rd,
    input logic [WindowWidth-1:0] beta_rd_window,
    input logic beta_take,
    input logic beta_take_last,
    input logic beta_wr,
    input logic [WindowWidth-1:0] beta_wr_window,
    input metric_vec_t [NumSiso-1:0] beta_end,
    input logic alpha_wr,
    input metric_vec_t [NumSiso-1:0] alpha_end
);
  typedef struct packed {
    metric_vec_t [NumSiso-1:0] beta_start;
    metric_vec_t [NumSiso-1:0] alpha_start;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  wk_siso_bound #(
      .NumSiso    (NumSiso),
      .WindowWidth(WindowWidth)
  ) u_gold (
      .clk           (clk),
      .adv           (adv),
      .double_binary (double_binary),
      .code          (code),
      .bank          (bank),
      .first_iter    (first_iter),
      .tail_beta     (tail_beta),
      .beta_rd       (beta_rd),
      .beta_rd_window(beta_rd_window),
      .beta_take     (beta_take),
      .beta_take_last(beta_take_last),
      .beta_start    (gold.beta_start),
      .beta_wr       (beta_wr),
      .beta_wr_window(beta_wr_window),
      .beta_end      (beta_end),
      .alpha_wr      (alpha_wr),
      .alpha_end     (alpha_end),
      .alpha_start   (gold.alpha_start)
  );

  wk_siso_bound_mutant #(
      .NumSiso    (NumSiso),
      .WindowWidth(WindowWidth)
  ) u_mutant (
      .clk           (clk),
      .adv           (adv),
      .double_binary (double_binary),
      .code          (code),
      .bank          (bank),
      .first_iter    (first_iter),
      .tail_beta     (tail_beta),
      .beta_rd       (beta_rd),
      .beta_rd_window(beta_rd_window),
      .beta_take     (beta_take),
      .beta_take_last(beta_take_last),
      .beta_start    (mutant.beta_start),
      .beta_wr       (beta_wr),
      .beta_wr_window(beta_wr_window),
      .beta_end      (beta_end),
      .alpha_wr      (alpha_wr),
      .alpha_end     (alpha_end),
      .alpha_start   (mutant.alpha_start)
  );

  // Half-iteration tracking, as in the SISO array checker. The setup input marks the first
  // cycle with a new set-up, the cycle after the array's hi_start.
  logic init = 1'b1;
  logic hold_q;
  logic hold;
  logic hold_next;
  logic [1:0][1:0] stored_q;
  logic last_code_q;
  logic last_bank_q;
  logic last_first_iter_q;
  metric_vec_t [NumSiso-1:0] last_alpha_end_q;

  assign hold = hold_q && !setup;
  assign hold_next = hold || (alpha_wr && adv);

  always_ff @(posedge clk) begin
    init <= 1'b0;
    hold_q <= hold_next;
    stored_q[code][bank] <= hold_next;
    last_code_q <= code;
    last_bank_q <= bank;
    last_first_iter_q <= first_iter;
    last_alpha_end_q <= alpha_end;
  end

  // Assumptions on the array around the unit, each the property of an assertion of the
  // SISO array checker
  always_comb begin
    if (!init) begin
      // a_bound_setup: code, bank and first iteration load only at hi_start
      if (!setup) begin
        assume (code == last_code_q && bank == last_bank_q && first_iter == last_first_iter_q);
      end

      // a_alpha_hold: no forward step follows the last one before the next set-up
      if (hold) begin
        assume (alpha_end == last_alpha_end_q);
      end
    end

    // a_alpha_stored: a later iteration follows a whole half-iteration of the same code
    if (!first_iter) begin
      assume (stored_q[code][!bank]);
    end
  end

  // The boundary RAMs of the two copies see the same reads and writes, so they answer alike
  logic same_beta;

  assign same_beta = (u_gold.beta_rdata == u_mutant.beta_rdata);

  for (genvar lane = 0; lane < NumSiso; lane++) begin : g_lane
    always_comb begin
      assume (u_gold.g_lane[lane].u_beta.answer == u_mutant.g_lane[lane].u_beta.answer);
    end
  end

  // Both copies start alike, except the entry of the current code and bank, which the
  // mutant may have loaded already. Nothing is stored yet, so every other entry is marked
  // whole.
  always_comb begin
    if (init) begin
      assume (!hold_q && stored_q == '1 && same_beta);
      for (int lane = 0; lane < NumSiso; lane++) begin
        for (int c = 0; c < NumCodes; c++) begin
          for (int b = 0; b < NumBanks; b++) begin
            if (c != code || b != bank) begin
              assume (u_gold.alpha_q[lane][c][b] == u_mutant.alpha_q[lane][c][b]);
            end
          end
        end
      end
      assume (gold == mutant);
    end else begin
      assert (same_beta);
      // Every entry stored whole agrees, and so does the current one after its store
      for (int lane = 0; lane < NumSiso; lane++) begin
        for (int c = 0; c < NumCodes; c++) begin
          for (int b = 0; b < NumBanks; b++) begin
            if (stored_q[c][b] && (c != last_code_q || b != last_bank_q)) begin
              assert (u_gold.alpha_q[lane][c][b] == u_mutant.alpha_q[lane][c][b]);
            end
          end
        end
      end
      if (hold_q) begin
        for (int lane = 0; lane < NumSiso; lane++) begin
          assert (u_gold.alpha_q[lane][last_code_q][last_bank_q] == last_alpha_end_q[lane]);
          assert (u_mutant.alpha_q[lane][last_code_q][last_bank_q] == last_alpha_end_q[lane]);
        end
      end
    end
    assert (gold == mutant);
  end

  // The fault's case: a later iteration starts from an entry that the two copies held
  // differently while its half-iteration ran
  logic [1:0][1:0] differ;
  logic [1:0][1:0] differed_q;

  always_comb begin
    differ = '0;
    for (int lane = 0; lane < NumSiso; lane++) begin
      for (int c = 0; c < NumCodes; c++) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (u_gold.alpha_q[lane][c][b] != u_mutant.alpha_q[lane][c][b]) begin
            differ[c][b] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    differed_q <= init ? '0 : (differed_q | differ);
  end

  always_comb begin
    if (!init) begin
      cover (!first_iter && differed_q[code][!bank]);
    end
  end
endmodule

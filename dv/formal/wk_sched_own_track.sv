// Who holds each input buffer and each encode context, seen from the scheduler's unit handshakes
module wk_sched_own_track
  import wk_pkg::*;
#(
    localparam int NumBufs = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                load_start_valid,
    input logic                load_start_ready,
    input logic [CtxWidth-1:0] load_ctx,
    input logic                load_buf_sel,
    input logic                load_done,

    input logic                dec_start_valid,
    input logic                dec_start_ready,
    input logic [CtxWidth-1:0] dec_ctx,
    input logic                dec_buf_sel,
    input logic                dec_released,
    input logic [CtxWidth-1:0] dec_released_ctx,
    input logic                dec_result_valid,
    input logic                dec_result_ready,
    input logic [CtxWidth-1:0] dec_result_ctx,
    input logic                dec_abort_valid,
    input logic [CtxWidth-1:0] dec_abort_ctx,
    input logic                dec_abort_done,

    input logic                wb_start_valid,
    input logic                wb_start_ready,
    input logic [CtxWidth-1:0] wb_ctx,
    input logic                wb_buf_sel,
    input logic                wb_released,
    input logic                wb_done,

    input logic                enc_start_valid,
    input logic                enc_start_ready,
    input logic [CtxWidth-1:0] enc_ctx,
    input logic                enc_result_valid,
    input logic                enc_result_ready,
    input logic [CtxWidth-1:0] enc_result_ctx,
    input logic                enc_abort_valid,
    input logic [CtxWidth-1:0] enc_abort_ctx,
    input logic                enc_abort_done,

    input logic [NumBufs-1:0][2:0] buf_state,

    // Rate recovery: from the taken start to done
    output logic                load_run,
    output logic                load_run_buf,
    output logic [CtxWidth-1:0] load_run_ctx,

    // Decoder: reads the buffer from the taken start to the release, result or abort
    output logic [NumBufs-1:0]               dec_reading,
    output logic [NumBufs-1:0][CtxWidth-1:0] dec_reader,
    output logic [ NumCtx-1:0]               dec_holds,

    // Soft-buffer manager: the read-out runs from the taken start to released or done
    output logic                wb_run,
    output logic                wb_run_buf,
    output logic [CtxWidth-1:0] wb_run_ctx,
    output logic                wb_reading,

    // Owner of each buffer from the load offer until the buffer is next free
    output logic [NumBufs-1:0]               grant,
    output logic [NumBufs-1:0]               own_valid,
    output logic [NumBufs-1:0][CtxWidth-1:0] own_ctx,

    // Contexts the encoder holds, from the taken start to the result or abort
    output logic [NumCtx-1:0] enc_holds
);
  localparam logic [2:0] BufFree = 3'd0;

  logic load_offered;
  logic dec_abort_open;
  logic [CtxWidth-1:0] dec_abort_for;
  logic enc_abort_open;
  logic [CtxWidth-1:0] enc_abort_for;

  // A load offer rises only after the previous load has ended
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_offered <= 1'b0;
    end else begin
      load_offered <= load_start_valid;
    end
  end

  for (genvar b = 0; b < NumBufs; b++) begin : g_grant
    assign grant[b] = load_start_valid && !load_offered && load_buf_sel == 1'(b);
  end

  // Rate recovery
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_run <= 1'b0;
      load_run_buf <= 1'b0;
      load_run_ctx <= '0;
    end else if (load_start_valid && load_start_ready) begin
      load_run <= 1'b1;
      load_run_buf <= load_buf_sel;
      load_run_ctx <= load_ctx;
    end else if (load_done) begin
      load_run <= 1'b0;
    end
  end

  // Decoder aborts, one at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_abort_open <= 1'b0;
      dec_abort_for  <= '0;
      enc_abort_open <= 1'b0;
      enc_abort_for  <= '0;
    end else begin
      if (dec_abort_valid && !dec_abort_open) begin
        dec_abort_open <= 1'b1;
        dec_abort_for  <= dec_abort_ctx;
      end else if (dec_abort_done) begin
        dec_abort_open <= 1'b0;
      end
      if (enc_abort_valid && !enc_abort_open) begin
        enc_abort_open <= 1'b1;
        enc_abort_for  <= enc_abort_ctx;
      end else if (enc_abort_done) begin
        enc_abort_open <= 1'b0;
      end
    end
  end

  // Decoder reads and jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_reading <= '0;
      dec_reader  <= '0;
      dec_holds   <= '0;
    end else begin
      for (int b = 0; b < NumBufs; b++) begin
        if ((dec_released && dec_released_ctx == dec_reader[b]) ||
            (dec_result_valid && dec_result_ready && dec_result_ctx == dec_reader[b]) ||
            (dec_abort_done && dec_abort_open && dec_abort_for == dec_reader[b])) begin
          dec_reading[b] <= 1'b0;
        end
      end
      for (int i = 0; i < NumCtx; i++) begin
        if ((dec_result_valid && dec_result_ready && int'(dec_result_ctx) == i) ||
            (dec_abort_done && dec_abort_open && int'(dec_abort_for) == i)) begin
          dec_holds[i] <= 1'b0;
        end
      end
      if (dec_start_valid && dec_start_ready) begin
        dec_reading[dec_buf_sel] <= 1'b1;
        dec_reader[dec_buf_sel] <= dec_ctx;
        dec_holds[dec_ctx] <= 1'b1;
      end
    end
  end

  // Write-back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_run <= 1'b0;
      wb_run_buf <= 1'b0;
      wb_run_ctx <= '0;
      wb_reading <= 1'b0;
    end else if (wb_start_valid && wb_start_ready) begin
      wb_run <= 1'b1;
      wb_run_buf <= wb_buf_sel;
      wb_run_ctx <= wb_ctx;
      wb_reading <= 1'b1;
    end else begin
      if (wb_released || wb_done) begin
        wb_reading <= 1'b0;
      end
      if (wb_done) begin
        wb_run <= 1'b0;
      end
    end
  end

  // Buffer owners. The tenure ends in the cycle after the buffer is seen free.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_valid <= '0;
      own_ctx   <= '0;
    end else begin
      for (int b = 0; b < NumBufs; b++) begin
        if (grant[b]) begin
          own_valid[b] <= 1'b1;
          own_ctx[b]   <= load_ctx;
        end else if (buf_state[b] == BufFree) begin
          own_valid[b] <= 1'b0;
        end
      end
    end
  end

  // Encode contexts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc_holds <= '0;
    end else begin
      for (int i = 0; i < NumCtx; i++) begin
        if ((enc_result_valid && enc_result_ready && int'(enc_result_ctx) == i) ||
            (enc_abort_done && enc_abort_open && int'(enc_abort_for) == i)) begin
          enc_holds[i] <= 1'b0;
        end
      end
      if (enc_start_valid && enc_start_ready) begin
        enc_holds[enc_ctx] <= 1'b1;
      end
    end
  end
endmodule

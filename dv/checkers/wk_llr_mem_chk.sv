// Bank access and read latency checks of the LLR and extrinsic memories
module wk_llr_mem_chk
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic rd_xfer,
    input logic rd_data_valid,
    input logic rd_buf,
    input logic rd_copy,
    input logic a_valid,
    input logic a_buf,
    input logic a_half2,
    input logic w_valid,
    input logic w_split,
    input logic w_copy,
    input logic [1:0][1:0] rd_count,
    input logic [1:0][1:0] wq_count,
    input logic [1:0][2:0][1:0] chan_wr_req,
    input logic [1:0][2:0][1:0] chan_rd_req,
    input logic [1:0][1:0] soft_rd_req,
    input logic [1:0][1:0] soft_wr_req,
    input logic [1:0][1:0] soft_pl_req,
    input logic code_db,
    input logic w_db,
    input logic [1:0] ext11_rd_req,
    input logic [1:0] ext11_wr_req,
    input logic [1:0][2:0][1:0] chan_rb_req,
    input logic [1:0][1:0][1:0] exp_wr_req,
    input logic [1:0][1:0][1:0] exp_rb_req
);
  // Word accesses per array in this cycle, each covering every sub-bank once. The value-11
  // array of a copy counts as one more array of that copy.
  int   chan_access[2][3] [2];
  int   soft_access[2][2];
  int   ext11_access[2];
  logic bank_ok;
  logic buffer_ok;

  always_comb begin
    bank_ok = 1'b1;
    for (int buffer = 0; buffer < 2; buffer++) begin
      for (int stream = 0; stream < 3; stream++) begin
        for (int parity = 0; parity < 2; parity++) begin
          chan_access[buffer][stream][parity] = int'(chan_wr_req[buffer][stream][parity]);
          if (stream == 0) begin
            if (rd_buf == buffer[0]) begin
              chan_access[buffer][stream][parity] += int'(rd_count[parity]);
            end
          end else begin
            chan_access[buffer][stream][parity] += int'(chan_rd_req[buffer][stream][parity]);
          end
          if (chan_access[buffer][stream][parity] > 1) bank_ok = 1'b0;
        end
      end
    end
    for (int copy = 0; copy < 2; copy++) begin
      for (int parity = 0; parity < 2; parity++) begin
        soft_access[copy][parity] = int'(soft_pl_req[copy][parity]);
        if (rd_copy == copy[0]) soft_access[copy][parity] += int'(rd_count[parity]);
        if (w_copy == copy[0]) soft_access[copy][parity] += int'(wq_count[parity]);
        if (soft_access[copy][parity] > 1) bank_ok = 1'b0;
      end
      ext11_access[copy] = int'(ext11_rd_req[copy]) + int'(ext11_wr_req[copy]);
      if (ext11_access[copy] > 1) bank_ok = 1'b0;
    end
  end

  // A buffer being read by the decoder takes no channel write
  always_comb begin
    buffer_ok = 1'b1;
    for (int buffer = 0; buffer < 2; buffer++) begin
      if (chan_wr_req[buffer] != '0 &&
          (chan_rd_req[buffer] != '0 || (a_valid && a_buf == buffer[0]))) begin
        buffer_ok = 1'b0;
      end
    end
  end

  // The read-out owns its buffer: no export write, load or decoder access meets it
  logic readout_ok;

  always_comb begin
    readout_ok = 1'b1;
    for (int buffer = 0; buffer < 2; buffer++) begin
      if ((chan_rb_req[buffer] != '0 || exp_rb_req[buffer] != '0) && (exp_wr_req[buffer] != '0 ||
          chan_wr_req[buffer] != '0 || chan_rd_req[buffer] != '0)) begin
        readout_ok = 1'b0;
      end
    end
  end

  a_bank_single_access :
  assert property (@(posedge clk) disable iff (!rst_n) bank_ok)
  else $error("a sub-bank sees two accesses in one cycle");

  a_soft_not_read_and_written :
  assert property (@(posedge clk) disable iff (!rst_n) (soft_rd_req & soft_wr_req) == '0)
  else $error("an extrinsic array is read and written in one cycle");

  a_chan_not_read_and_written :
  assert property (@(posedge clk) disable iff (!rst_n) (chan_rd_req & chan_wr_req) == '0)
  else $error("a channel array is read and written in one cycle");

  a_buffer_not_written_while_read :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_ok)
  else $error("a channel buffer is written while the decoder reads it");

  a_export_not_read_and_written :
  assert property (@(posedge clk) disable iff (!rst_n) (exp_wr_req & exp_rb_req) == '0)
  else $error("an export array is read and written in one cycle");

  a_chan_readback_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chan_rb_req & (chan_wr_req | chan_rd_req)) == '0)
  else $error("a channel array is read back in a cycle it is loaded or decoded");

  a_readout_buffer_owned :
  assert property (@(posedge clk) disable iff (!rst_n) readout_ok)
  else $error("the read-out reads a buffer that a load, decode or export uses");

  // Exports go to the buffer being decoded, never to one being loaded
  a_export_not_in_loading_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (exp_wr_req[0] == '0 || chan_wr_req[0] == '0) &&
      (exp_wr_req[1] == '0 || chan_wr_req[1] == '0))
  else $error("an export write goes to a buffer being loaded");

  a_ext11_double_binary_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ext11_rd_req == '0 || code_db) && (ext11_wr_req == '0 || w_db))
  else $error("a value-11 array is used by a binary job");

  a_read_split_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) a_half2 |-> !advance)
  else $error("second half of a split read without a stall");

  a_write_split_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) (w_valid && w_split) |-> !advance)
  else $error("second half of a split write without a stall");

  // Read data exactly SisoRdLatency non-stalled cycles after the transfer
  logic [SisoRdLatency-1:0] expect_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else if (advance) begin
      expect_valid <= {expect_valid[SisoRdLatency-2:0], rd_xfer};
    end
  end

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> rd_data_valid == expect_valid[SisoRdLatency-1])
  else $error("read data valid out of step with the transfers");
endmodule

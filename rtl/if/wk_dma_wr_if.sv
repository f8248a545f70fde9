// DMA write client: one request at a time, data in as a byte stream. error rises at the
// first error response of the request and holds until done. From then on, or from a stop
// by the user, no further burst of the request is issued and data offered is taken and
// dropped. done follows once every burst already issued has its response and the user has
// either stopped or handed over its last beat.
interface wk_dma_wr_if;
  import wk_pkg::*;

  logic req_valid;
  logic req_ready;
  logic [AddrWidth-1:0] req_addr;
  logic [XferLenWidth-1:0] req_len;

  logic dat_valid;
  logic dat_ready;
  logic [AxiDataWidth-1:0] dat_data;
  logic [BeatCountWidth-1:0] dat_count;
  logic dat_last;

  logic done;
  logic done_error;

  logic stop;
  logic error;

  logic abort;
  logic busy;
  logic axi_pending;
  logic axi_beat;
  logic abandoned;

  modport client(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_len,
      output dat_valid,
      input dat_ready,
      output dat_data,
      output dat_count,
      output dat_last,
      input done,
      input done_error,
      output stop,
      input error,
      output abort,
      input busy,
      input axi_pending,
      input axi_beat,
      input abandoned
  );

  modport dma(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_len,
      input dat_valid,
      output dat_ready,
      input dat_data,
      input dat_count,
      input dat_last,
      output done,
      output done_error,
      input stop,
      output error,
      input abort,
      output busy,
      output axi_pending,
      output axi_beat,
      output abandoned
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input dat_valid,
      input dat_ready,
      input dat_last,
      input done,
      input done_error,
      input stop,
      input error,
      input abort,
      input busy,
      input axi_pending,
      input axi_beat
  );
endinterface

// Lint harness: iteration control alone, with its interfaces left open
module wk_iter_lint_top #(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n
);
  wk_dec_if dec ();
  wk_siso_ctl_if sctl ();
  wk_mem_ctl_if #(.NumSiso(NumSiso)) mctl ();
  wk_siso_mem_if #(.NumSiso(NumSiso)) smem ();
  wk_dma_wr_if out_wr ();

  wk_iter_ctrl #(
      .NumSiso(NumSiso)
  ) u_iter_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .dec   (dec.unit),
      .sctl  (sctl.ctrl),
      .mctl  (mctl.ctrl),
      .smem  (smem.monitor),
      .out_wr(out_wr.client)
  );
endmodule

`verilator_config
// The package holds the whole format set; not every build uses every constant
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/wk_pkg.sv"
// The interfaces name their stop handshake abort; the clash is only with a C++ library name
lint_off -rule SYMRSVDWORD -file "*rtl/if/*.sv"
// Only the error bit of an AXI response matters: OKAY and EXOKAY both mean success
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_axi_if.sv" -match "*'bresp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_axi_if.sv" -match "*'rresp'*"
// The DMA sizes write bursts and strobes from the request length; count and last serve the checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_dma_wr_if.sv" -match "*'dat_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_dma_wr_if.sv" -match "*'dat_last'*"
// Busy flags are for the checkers and the idle status; the scheduler follows the done handshakes
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_dma_wr_if.sv" -match "*'busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_load_if.sv" -match "*'busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_dec_if.sv" -match "*'busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_wb_if.sv" -match "*'busy'*"
// Job records travel whole; each unit reads the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_load_if.sv" -match "*'job'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_dec_if.sv" -match "*'job'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_wb_if.sv" -match "*'job'*"
// The soft-buffer manager reads SB_BASE and SB_STRIDE of the configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/sb/wk_softbuf.sv" -match "*'cfg'*"
// The memories follow the stated write order with their own counter; the pair index serves the checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_siso_mem_if.sv" -match "*'wr_pair'*"
// The memories and the address generator derive L from K, which holds L of the two-decoder build too
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wk_mem_ctl_if.sv" -match "*'seg_len'*"

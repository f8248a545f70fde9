# Directed test of the interleaver address generator with the LLR and extrinsic memories
IL_TB_FILES := rtl/pkg/wk_pkg.sv \
	rtl/if/wk_tbl_if.sv rtl/if/wk_llr_wr_if.sv rtl/if/wk_llr_rb_if.sv rtl/if/wk_siso_mem_if.sv \
	rtl/if/wk_mem_ctl_if.sv rtl/if/wk_route_if.sv \
	rtl/common/wk_fifo.sv rtl/common/wk_ram_1p.sv rtl/common/wk_ram_1r1w.sv \
	$(shell cat rtl/il/il.f rtl/mem/mem.f) \
	dv/checkers/wk_llr_mem_chk.sv dv/checkers/wk_il_agen_chk.sv dv/checkers/wk_mem_binds.sv \
	dv/model/wk_model_dpi_pkg.sv dv/il/tb_il.sv

UNIT_TESTS += test-il
.PHONY: test-il
test-il:
	for siso in 8 2; do \
	  mkdir -p $(BUILD)/il/siso$$siso && \
	  $(VERILATOR) $(SIM_FLAGS) -GNumSiso=$$siso --top-module tb_il \
	    -Mdir $(BUILD)/il/siso$$siso -o tb_il $(IL_TB_FILES) $(MODEL_SRC) && \
	  $(BUILD)/il/siso$$siso/tb_il || exit 1; \
	done

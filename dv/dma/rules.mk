# DMA unit testbench
DMA_BUILD := $(BUILD)/dma
DMA_SEEDS ?= 1 2 3
DMA_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -j 2 --build-jobs 2 -CFLAGS "-O1"

UNIT_TESTS += test-dma
.PHONY: test-dma

$(DMA_BUILD)/obj/tb_dma: dv/dma/tb_dma.f rtl/dma/dma.f $(wildcard rtl/dma/*.sv dv/dma/*.sv) \
		rtl/pkg/wk_pkg.sv $(wildcard rtl/if/wk_*.sv rtl/common/*.sv)
	mkdir -p $(DMA_BUILD)
	$(VERILATOR) $(DMA_SIM_FLAGS) -f dv/dma/tb_dma.f --top-module tb_dma \
		-Mdir $(DMA_BUILD)/obj -o tb_dma > $(DMA_BUILD)/build.log 2>&1 \
		|| { tail -40 $(DMA_BUILD)/build.log; exit 1; }

test-dma: $(DMA_BUILD)/obj/tb_dma
	for seed in $(DMA_SEEDS); do \
		echo "tb_dma seed $$seed"; \
		timeout 120 $(DMA_BUILD)/obj/tb_dma +verilator+seed+$$seed +verilator+error+limit+1000 \
			> $(DMA_BUILD)/seed$$seed.log 2>&1 && status=0 || status=$$?; \
		grep -v '^- ' $(DMA_BUILD)/seed$$seed.log | tail -n 12; \
		if [ $$status -eq 124 ]; then echo "TIME-OUT tb_dma seed $$seed after 120 s"; exit 1; fi; \
		if [ $$status -ne 0 ]; then echo "tb_dma seed $$seed exited with $$status"; exit 1; fi; \
		tail -n 20 $(DMA_BUILD)/seed$$seed.log | grep -Eq '^[0-9]+ passed, 0 failed$$' \
			|| { echo "tb_dma seed $$seed: no passing result line"; exit 1; }; \
	done

# Reference model: self-tests, DPI smoke test, error-rate run and table generation
MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_CC_FLAGS := -std=c11 -O2 -Wall -Wextra -I$(MODEL_DIR)
MODEL_C_SRC := $(filter-out $(MODEL_DIR)/wk_dpi.c,$(MODEL_SRC))
MODEL_HDR := $(wildcard $(MODEL_DIR)/*.h) $(MODEL_DIR)/wk_table_default.inc
MODEL_SMOKE_SV := rtl/pkg/wk_pkg.sv rtl/il/wk_il_default_pkg.sv $(MODEL_DIR)/wk_model_dpi_pkg.sv $(MODEL_DIR)/tb_model_smoke.sv
MODEL_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	-j 2 --build-jobs 2 -CFLAGS -O1 -CFLAGS -I$(CURDIR)/$(MODEL_DIR)

.PHONY: test-model ber ber-window ber-bicm model-table model-examples span-db span-logmap
UNIT_TESTS += test-model

$(MODEL_BUILD)/wk_test: $(MODEL_DIR)/wk_test_main.c $(MODEL_C_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CC_FLAGS) -o $@ $(MODEL_DIR)/wk_test_main.c $(MODEL_C_SRC) -lm

$(MODEL_BUILD)/wk_ber: $(MODEL_DIR)/wk_ber_main.c $(MODEL_C_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CC_FLAGS) -pthread -o $@ $(MODEL_DIR)/wk_ber_main.c $(MODEL_C_SRC) -lm

$(MODEL_BUILD)/wk_bicm: $(MODEL_DIR)/wk_bicm_main.c $(MODEL_C_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CC_FLAGS) -o $@ $(MODEL_DIR)/wk_bicm_main.c $(MODEL_C_SRC) -lm

$(MODEL_BUILD)/wk_tablegen: $(MODEL_DIR)/wk_tablegen_main.c $(MODEL_DIR)/wk_table.c \
		$(MODEL_DIR)/wk_code.c $(MODEL_DIR)/wk_table_default.c $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CC_FLAGS) -o $@ $(MODEL_DIR)/wk_tablegen_main.c $(MODEL_DIR)/wk_table.c \
		$(MODEL_DIR)/wk_code.c $(MODEL_DIR)/wk_table_default.c -lm

$(MODEL_BUILD)/smoke/Vtb_model_smoke: $(MODEL_SMOKE_SV) $(MODEL_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)/smoke
	$(VERILATOR) $(MODEL_VFLAGS) $(MODEL_SMOKE_SV) $(MODEL_SRC) --top-module tb_model_smoke \
		-Mdir $(MODEL_BUILD)/smoke -o Vtb_model_smoke > $(MODEL_BUILD)/smoke/build.log

test-model: $(MODEL_BUILD)/wk_test $(MODEL_BUILD)/smoke/Vtb_model_smoke
	status=0; \
	$(MODEL_BUILD)/wk_test || status=1; \
	$(MODEL_BUILD)/smoke/Vtb_model_smoke || status=1; \
	exit $$status

# Outside CI: fixed point against floating point at one K, E, iteration count and LLR scale,
# then the metric span search. The blocks of a point are spread over WORKERS processes.
# CODE=db runs the double-binary code (whole buffer 3K, no span search after the sweep: that
# is make span-db). MODE=logmap puts the fixed-point decoder in log-MAP mode. DECODERS picks
# one curve (fixed or float), whose name then goes into the log name. The span search, which
# is the max-log one, follows only the default run of the binary code.
MODEL_BER_CODE = $(or $(CODE),binary)
MODEL_BER_DB = $(filter db,$(MODEL_BER_CODE))
MODEL_BER_MODE = $(or $(MODE),maxlog)
MODEL_BER_LOGMAP = $(filter logmap,$(MODEL_BER_MODE))
MODEL_BER_DECODERS = $(or $(DECODERS),fixed$(comma)float)
MODEL_BER_K = $(or $(K),1024)
MODEL_BER_E = $(or $(E),$(shell echo $$((3 * $(MODEL_BER_K) $(if $(MODEL_BER_DB),,+ 12)))))
MODEL_BER_ITER = $(or $(ITER),8)
MODEL_BER_SCALE = $(or $(SCALE),4)
MODEL_BER_START = $(or $(START),0.5)
MODEL_BER_WORKERS = $(or $(WORKERS),$(shell nproc))
MODEL_BER_LOG = $(MODEL_BUILD)/ber_$(if $(MODEL_BER_DB),db_)k$(MODEL_BER_K)_e$(MODEL_BER_E)_i$(MODEL_BER_ITER)_s$(MODEL_BER_SCALE)$(if $(MODEL_BER_LOGMAP),_logmap)$(if $(DECODERS),_$(subst $(comma),_,$(DECODERS))).log

ber: $(MODEL_BUILD)/wk_ber
	$(MODEL_BUILD)/wk_ber ber -x $(MODEL_BER_CODE) -m $(MODEL_BER_MODE) -k $(MODEL_BER_K) \
		-e $(MODEL_BER_E) -i $(MODEL_BER_ITER) -s $(MODEL_BER_SCALE) -b $(MODEL_BER_START) \
		-j $(MODEL_BER_WORKERS) -d $(MODEL_BER_DECODERS) | tee $(MODEL_BER_LOG)
	$(if $(MODEL_BER_DB)$(MODEL_BER_LOGMAP)$(DECODERS),,$(MODEL_BUILD)/wk_ber span | tee -a $(MODEL_BER_LOG))

# Outside CI: metric span search of the double-binary code, which proves the a-priori clip R
# (WK_DB_APR_CLIP). SPAN_R is the range of R to bisect, SPAN_DEPTH the deepest window.
MODEL_SPAN_R = $(or $(SPAN_R),31$(comma)62)
MODEL_SPAN_DEPTH = $(or $(SPAN_DEPTH),4)
MODEL_SPAN_THREADS = $(or $(WORKERS),2)

span-db: $(MODEL_BUILD)/wk_ber
	$(MODEL_BUILD)/wk_ber span-db -r $(MODEL_SPAN_R) -k $(MODEL_SPAN_DEPTH) \
		-j $(MODEL_SPAN_THREADS) | tee $(MODEL_BUILD)/span_db.log

# Outside CI: span proof of log-MAP mode (code definition, Log-MAP mode, Span bound). Checks the
# binary a-priori limit of 95 and bisects the double-binary clip R_L over SPAN_R, which must
# equal WK_DB_APR_CLIP_LOGMAP and the package's DbAprClipLogMap.
MODEL_SPAN_LOGMAP_R = $(or $(SPAN_R),46$(comma)58)
MODEL_SPAN_PKG_CLIP = $(shell sed -n 's/^ *localparam int DbAprClipLogMap = \([0-9]*\);.*/\1/p' rtl/pkg/wk_pkg.sv)

span-logmap: $(MODEL_BUILD)/wk_ber
	$(MODEL_BUILD)/wk_ber span-logmap -r $(MODEL_SPAN_LOGMAP_R) -k $(MODEL_SPAN_DEPTH) \
		-j $(MODEL_SPAN_THREADS) -c '$(MODEL_SPAN_PKG_CLIP)' \
		| tee $(MODEL_BUILD)/span_logmap.log

# Outside CI: one burst of rate 5/6 and redundancy version 3 through the fixed-point decoder
# and floating-point log-MAP decoders that differ only in their windows
MODEL_WIN_K = $(or $(K),1024)
MODEL_WIN_E = $(or $(E),$(shell echo $$(((6 * $(MODEL_WIN_K) + 4) / 5))))
MODEL_WIN_RV = $(or $(RV),3)
MODEL_WIN_START = $(or $(START),5)
MODEL_WIN_SCALE = $(or $(SCALE),2)
MODEL_WIN_STEP = $(or $(STEP),0.25)
MODEL_WIN_DECODERS = $(or $(DECODERS),$(subst $(space),$(comma),fixed float-sub32 float float-sub64 float-sub32-warm32))
MODEL_WIN_LOG = $(MODEL_BUILD)/ber_window_k$(MODEL_WIN_K)_e$(MODEL_WIN_E)_rv$(MODEL_WIN_RV)_s$(MODEL_WIN_SCALE)$(if $(ENTRY),_p$(subst $(comma),_,$(ENTRY))).log

ber-window: $(MODEL_BUILD)/wk_ber
	$(MODEL_BUILD)/wk_ber ber -k $(MODEL_WIN_K) -e $(MODEL_WIN_E) -r $(MODEL_WIN_RV) \
		-i $(MODEL_BER_ITER) -s $(MODEL_WIN_SCALE) -b $(MODEL_WIN_START) -t $(MODEL_WIN_STEP) \
		-j $(MODEL_BER_WORKERS) -d $(MODEL_WIN_DECODERS) $(if $(ENTRY),-p $(ENTRY)) -c -g \
		| tee $(MODEL_WIN_LOG)

# Outside CI: iterative demapping over 16-QAM with the soft-output export fed back, K=1024 at
# rate 1/2. DECODER is fixed (bit-exact export) or float, COMBINE none, own or combined (two
# bursts, the export against the burst's own LLR or against the combined one), LABEL sp or
# gray. MODE=logmap, APRIORI (a scale of the demapper's a-priori input) and SCALE (the burst's
# units per nat, 4 by default, which the demapper also divides the export by) are receiver
# choices outside the target's set-up. The blocks of a point are spread over WORKERS processes.
MODEL_BICM_CODE = $(or $(CODE),binary)
MODEL_BICM_DECODER = $(or $(DECODER),fixed)
MODEL_BICM_COMBINE = $(or $(COMBINE),none)
MODEL_BICM_LABEL = $(or $(LABEL),sp)
MODEL_BICM_PASSES = $(or $(PASSES),4)
MODEL_BICM_START = $(or $(START),3)
MODEL_BICM_STEP = $(or $(STEP),0.1)
MODEL_BICM_POINTS = $(or $(POINTS),30)
MODEL_BICM_WORKERS = $(or $(WORKERS),3)
MODEL_BICM_LOG = $(MODEL_BUILD)/bicm_$(MODEL_BICM_CODE)_$(MODEL_BICM_DECODER)_$(MODEL_BICM_COMBINE)_$(MODEL_BICM_LABEL)$(if $(filter logmap,$(MODE)),_logmap)$(if $(APRIORI),_a$(APRIORI))$(if $(SCALE),_s$(SCALE)).log

ber-bicm: $(MODEL_BUILD)/wk_bicm
	$(MODEL_BUILD)/wk_bicm -x $(MODEL_BICM_CODE) -d $(MODEL_BICM_DECODER) \
		-c $(MODEL_BICM_COMBINE) -l $(MODEL_BICM_LABEL) -p $(MODEL_BICM_PASSES) \
		-b $(MODEL_BICM_START) -t $(MODEL_BICM_STEP) -n $(MODEL_BICM_POINTS) \
		-j $(MODEL_BICM_WORKERS) $(if $(filter logmap,$(MODE)),-L) $(if $(APRIORI),-a $(APRIORI)) \
		$(if $(SCALE),-s $(SCALE)) | tee $(MODEL_BICM_LOG)

# Regenerates the default table in the RTL and in the model
model-table: $(MODEL_BUILD)/wk_tablegen
	$(MODEL_BUILD)/wk_tablegen rtl/il/wk_il_default_pkg.sv $(MODEL_DIR)/wk_table_default.inc \
		| tee $(MODEL_BUILD)/tablegen.log

# Prints the worked examples of the double-binary code, with the default table in the model,
# and those of log-MAP mode
model-examples: $(MODEL_BUILD)/wk_tablegen $(MODEL_BUILD)/wk_test
	$(MODEL_BUILD)/wk_tablegen --examples
	$(MODEL_BUILD)/wk_test --examples

# Reference model: self-tests, DPI smoke test, error-rate run and table generation
MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_CC_FLAGS := -std=c11 -O2 -Wall -Wextra -I$(MODEL_DIR)
MODEL_C_SRC := $(filter-out $(MODEL_DIR)/wk_dpi.c,$(MODEL_SRC))
MODEL_HDR := $(wildcard $(MODEL_DIR)/*.h) $(MODEL_DIR)/wk_table_default.inc
MODEL_SMOKE_SV := rtl/pkg/wk_pkg.sv rtl/il/wk_il_default_pkg.sv $(MODEL_DIR)/wk_model_dpi_pkg.sv $(MODEL_DIR)/tb_model_smoke.sv
MODEL_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	-j 2 --build-jobs 2 -CFLAGS -O1 -CFLAGS -I$(CURDIR)/$(MODEL_DIR)

.PHONY: test-model ber model-table
UNIT_TESTS += test-model

$(MODEL_BUILD)/wk_test: $(MODEL_DIR)/wk_test_main.c $(MODEL_C_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CC_FLAGS) -o $@ $(MODEL_DIR)/wk_test_main.c $(MODEL_C_SRC) -lm

$(MODEL_BUILD)/wk_ber: $(MODEL_DIR)/wk_ber_main.c $(MODEL_C_SRC) $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CC_FLAGS) -o $@ $(MODEL_DIR)/wk_ber_main.c $(MODEL_C_SRC) -lm

$(MODEL_BUILD)/wk_tablegen: $(MODEL_DIR)/wk_tablegen_main.c $(MODEL_DIR)/wk_table.c \
		$(MODEL_DIR)/wk_code.c $(MODEL_HDR)
	mkdir -p $(MODEL_BUILD)
	$(CC) $(MODEL_CC_FLAGS) -o $@ $(MODEL_DIR)/wk_tablegen_main.c $(MODEL_DIR)/wk_table.c \
		$(MODEL_DIR)/wk_code.c -lm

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
# then the metric span search
MODEL_BER_K = $(or $(K),1024)
MODEL_BER_E = $(or $(E),$(shell echo $$((3 * $(MODEL_BER_K) + 12))))
MODEL_BER_ITER = $(or $(ITER),8)
MODEL_BER_SCALE = $(or $(SCALE),4)
MODEL_BER_START = $(or $(START),0.5)
MODEL_BER_LOG = $(MODEL_BUILD)/ber_k$(MODEL_BER_K)_e$(MODEL_BER_E)_i$(MODEL_BER_ITER)_s$(MODEL_BER_SCALE).log

ber: $(MODEL_BUILD)/wk_ber
	$(MODEL_BUILD)/wk_ber ber $(MODEL_BER_K) $(MODEL_BER_E) $(MODEL_BER_ITER) $(MODEL_BER_SCALE) \
		$(MODEL_BER_START) | tee $(MODEL_BER_LOG)
	$(MODEL_BUILD)/wk_ber span | tee -a $(MODEL_BER_LOG)

# Regenerates the default table in the RTL and in the model
model-table: $(MODEL_BUILD)/wk_tablegen
	$(MODEL_BUILD)/wk_tablegen rtl/il/wk_il_default_pkg.sv $(MODEL_DIR)/wk_table_default.inc \
		| tee $(MODEL_BUILD)/tablegen.log

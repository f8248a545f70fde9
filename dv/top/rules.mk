# Top-level testbench: CI tests (test-top) and throughput runs (perf)
TOP_DIR := dv/top
TOP_BUILD := $(BUILD)/top
TOP_SV := dv/model/wk_model_dpi_pkg.sv $(TOP_DIR)/wk_top_pkg.sv $(TOP_DIR)/wk_top_enc_pkg.sv \
	$(TOP_DIR)/wk_top_axi_mem.sv $(TOP_DIR)/wk_top_if.sv $(TOP_DIR)/wk_top_probe_if.sv \
	$(TOP_DIR)/wk_top_checker.sv \
	$(TOP_DIR)/wk_top_env_pkg.sv $(TOP_DIR)/tb_top.sv $(shell cat dv/checkers.f)
TOP_C := $(TOP_DIR)/wk_top_dpi.c $(TOP_DIR)/wk_top_enc_dpi.c $(MODEL_SRC)
TOP_VFLAGS := $(filter-out -j $(NPROC),$(SIM_FLAGS)) -j 2 --build-jobs 2
TOP_DEPS := $(TOP_SV) $(wildcard $(TOP_DIR)/*.svh) $(TOP_C) $(wildcard dv/model/*.h) $(RTL_F) \
	$(shell cat $(wildcard rtl/*.f rtl/*/*.f) 2>/dev/null | grep -v '^-f')

# Runs are NAME:SEED:DECODERS, for the full build (8) and the two-decoder build (2)
TOP_CI_RUNS := smoke:1:8 random:11:8 random:12:8 random:15:8 random:16:8 corner:3:8 \
	validation:4:8 errors:5:8 late_response:6:8 write_pending:7:8 watchdog:8:8 \
	queue_reset:9:8 global_reset:10:8 interrupts:13:8 regmap:14:8 ring_full:17:8 \
	small_ring:18:8 arbitration:19:8 random_errors:23:8 random_errors:24:8 \
	smoke:1:2 random:21:2 regmap:22:2 \
	encode:31:8 encode_loopback:32:8 encode_errors:33:8 encode_queue_reset:34:8 \
	encode_global_reset:35:8 encode_mixed:36:8 encode_random:37:8 encode_random_errors:38:8 \
	encode:39:2 encode_loopback:40:2 \
	harq_ir:41:8 harq_corner:42:8 harq_torn:43:8 harq_seq:44:8 harq_back_to_back:45:8 \
	harq_dr3:46:8 harq_errors:47:8 harq_resets:48:8 harq_walk:49:8 harq_corner:50:2 \
	harq_back_to_back_plain:51:8 \
	cover_fetch:61:8 cover_reset:62:8 \
	abort_record_read:81:8 abort_rr_verdict:82:8 abort_writeback:83:8 abort_sched:84:8 \
	abort_fetch:85:8 abort_sched_drain:86:8 \
	encode_order_read_error:71:8 encode_order_write_error:72:8 encode_order_read_error_swapped:73:8 \
	encode_order_write_error_swapped:74:8 encode_order_read_error_other_buffer:75:8 \
	encode_order_write_error_other_buffer:76:8 encode_order_random:77:8 encode_order_random:78:8 \
	encode_order_read_error:79:2 \
	config_wdog_lowered:101:8 config_reset_drain:102:8 config_block_enable:103:8 config_ring_writes:104:8 \
	config_coal:105:8 config_wdog_lowered:106:2 config_reset_drain:107:2 \
	db_decode:201:8 db_decode:202:2 db_encode:203:8 db_encode:204:2 db_loopback:205:8 \
	db_loopback:206:2 db_loopback_rv12:220:8 db_random_mixed:11:8 db_random_mixed:12:8 \
	db_random_mixed:21:2 db_random_errors:23:8 db_random_errors:24:8 db_random_encode:37:8 \
	db_harq_ir:207:8 db_harq_torn:221:8 db_harq_resets:222:8 db_record_code:208:8 \
	db_k896:209:8 db_erased:210:8 db_rv_wrap:211:8 db_table_bank:212:8 db_errors:213:8 \
	db_watchdog:214:8 db_queue_reset:215:8 db_global_reset:216:8 \
	db_encode_queue_reset:217:8 db_encode_global_reset:218:8 db_spec_example:219:8 \
	db_cover:223:8 \
	hr_descriptor:301:8 hr_record_read:302:8 hr_llr:303:8 hr_payload:304:8 hr_output:305:8 \
	hr_record_write:306:8 hr_encoded:307:8 hr_completion:308:8 hr_two_held:309:8 \
	hr_reserve_write:310:8 hr_reserve_read:311:8 hr_wdog_off:312:8 hr_completion_reset:313:8 \
	hr_random_reorder:314:8 hr_random_reorder_errors:315:8 harq_dr3_held_fetch:316:8 \
	hr_random_reorder:317:8 hr_output:318:2 hr_two_held:319:2 hr_random_reorder:320:2 \
	hr_two_record_writes:321:8 hr_two_record_writes:322:8 hr_two_record_writes:323:8 \
	hr_two_record_writes:324:2 hr_two_held_writeback:325:8 hr_two_held_writeback:326:8 \
	hr_two_held_writeback:327:2 hr_two_held_llr:328:8 hr_two_held_llr:329:8 hr_two_held_llr:330:2 \
	lm_decode:401:8 lm_db_decode:402:8 lm_decode:403:2 lm_db_decode:404:2 \
	lm_random_mixed:421:8 lm_random_mixed:422:8 lm_random_mixed:423:2 \
	lm_random_errors:424:8 lm_random_errors:425:8 \
	lm_harq_ir:405:8 lm_db_harq_ir:406:8 lm_harq_mode_change:407:8 \
	lm_validation:408:8 lm_validation:409:2 lm_caps:410:8 lm_caps:411:2 \
	lm_errors:412:8 lm_db_errors:413:8 lm_watchdog:414:8 lm_queue_reset:415:8 \
	lm_global_reset:416:8 lm_db_queue_reset:417:8 lm_db_global_reset:418:8 \
	lm_clocks:419:8 lm_clocks:420:2 lm_hr_output:426:8 lm_hr_record_write:427:8 \
	lm_hr_output:428:2 lm_hr_record_write:429:2 \
	lm_abort_watchdog:431:8 lm_abort_watchdog:432:2 lm_abort_global_reset:433:8 \
	lm_abort_global_reset:434:2 lm_random_kept:435:8 lm_random_kept_errors:436:8 \
	lm_random_kept_errors:437:8 lm_random_kept:438:2 lm_abort_queue_reset:439:8 \
	lm_abort_queue_reset:440:2
TOP_PERF_RUNS := perf_6144:1:8 perf_512:2:8 perf_encode_6144:3:8 perf_encode_512:4:8 \
	perf_decode_encode:5:8 perf_harq:6:8 db_perf_6144:7:8 db_perf_512:8:8 \
	db_perf_encode_6144:9:8 db_perf_encode_512:10:8 \
	lm_perf_6144:11:8 lm_perf_512:12:8 lm_db_perf_6144:13:8 lm_db_perf_512:14:8 \
	perf_measure_6144:15:2 perf_measure_512:16:2 db_perf_measure_6144:17:2 \
	db_perf_measure_512:18:2 lm_perf_measure_6144:19:2 lm_perf_measure_512:20:2 \
	lm_db_perf_measure_6144:21:2 lm_db_perf_measure_512:22:2

.PHONY: test-top perf top-build

TOP_TESTS += test-top

# The gate-level tests on the RTL, the export test at both sizes
TOP_CI_RUNS += gate_smoke:1:2 gate_export:701:8 gate_export:702:2

$(TOP_BUILD)/obj8/Vtb_top $(TOP_BUILD)/obj2/Vtb_top: $(TOP_BUILD)/obj%/Vtb_top: $(TOP_DEPS)
	mkdir -p $(TOP_BUILD)/obj$*
	$(VERILATOR) $(TOP_VFLAGS) -f $(RTL_F) $(TOP_SV) $(TOP_C) -I$(TOP_DIR) --top-module tb_top \
		-GNumSiso=$* -Mdir $(TOP_BUILD)/obj$* -o Vtb_top > $(TOP_BUILD)/build$*.log 2>&1 || \
		{ tail -n 40 $(TOP_BUILD)/build$*.log; exit 1; }

top-build: $(TOP_BUILD)/obj8/Vtb_top $(TOP_BUILD)/obj2/Vtb_top

# Runs TOP_JOBS at a time, then prints one line per run and the totals. A failing test named
# in KNOWN_FAILURES is reported as KNOWN and does not fail the target.
TOP_JOBS ?= $(NPROC)
define top_run
	@printf '%s\n' $(1) | tr : - | sed 's|^|$(TOP_BUILD)/|; s|$$|.rc|' | xargs rm -f
	@printf '%s\n' $(1) | xargs -P $(TOP_JOBS) -I{} sh -c 'IFS=:; set -- $$1; \
		$(TOP_BUILD)/obj$$3/Vtb_top +test=$$1 +seed=$$2 +verilator+rand+reset+2 \
		+verilator+seed+$$2 > $(TOP_BUILD)/$$1-$$2-$$3.log 2>&1; \
		echo $$? > $(TOP_BUILD)/$$1-$$2-$$3.rc' _ {}
	@pass=0; fail=0; known=0; for run in $(1); do \
		IFS=: read -r name seed decoders <<< "$$run"; \
		log=$(TOP_BUILD)/$$name-$$seed-$$decoders.log; \
		rc=$$(cat $(TOP_BUILD)/$$name-$$seed-$$decoders.rc 2>/dev/null || echo 1); \
		grep -E '^perf ' $$log || true; \
		if [ "$$rc" = 0 ] && grep -qE "^$$name: [0-9]+ passed, 0 failed$$" $$log; then \
			pass=$$((pass + 1)); echo "PASS $$name seed $$seed, $$decoders decoders"; \
		else \
			if [[ ",$$WK_KNOWN," == *",$$name,"* ]]; then \
				known=$$((known + 1)); echo "KNOWN $$name seed $$seed, $$decoders decoders ($$log)"; \
			else \
				fail=$$((fail + 1)); echo "FAIL $$name seed $$seed, $$decoders decoders ($$log)"; \
			fi; \
			grep -m 5 ERROR $$log || tail -n 5 $$log; \
			grep -E " passed, [0-9]+ failed" $$log || true; \
		fi; \
	done; echo "$$pass passed, $$fail failed, $$known known"; [ $$fail = 0 ]
endef

test-top: $(TOP_BUILD)/obj8/Vtb_top $(TOP_BUILD)/obj2/Vtb_top
	$(call top_run,$(TOP_CI_RUNS))

perf: $(TOP_BUILD)/obj8/Vtb_top $(TOP_BUILD)/obj2/Vtb_top
	$(call top_run,$(TOP_PERF_RUNS))

# Soft-output export
TOP_CI_RUNS += se_decode:501:8 se_decode:502:2 se_stop:503:8 se_stop:504:2 \
	se_saturated:505:8 se_saturated:506:2 se_combine:507:8 se_combine:508:2 \
	se_writeback:509:8 se_writeback:510:2 se_validation:511:8 se_validation:512:2 \
	se_caps:513:8 se_caps:514:2 se_mixed:515:8 se_mixed:516:2 \
	se_random_mixed:517:8 se_random_mixed:518:8 se_random_mixed:519:2

# Faults, held responses, watchdog and resets in the soft-output read-out, random export
# traffic, and the throughput with export on every job
TOP_CI_RUNS += se_write_errors:601:8 se_write_errors:602:2 se_read_error:603:8 se_read_error:604:2 \
	se_held:605:8 se_held:606:2 se_two_held:607:8 se_two_held:621:2 se_watchdog:608:8 \
	se_watchdog:609:2 se_queue_reset:610:8 se_queue_reset:611:2 se_global_reset:612:8 \
	se_global_reset:613:2 se_walk_repeat:614:8 se_readout_long:622:8 se_readout_long:623:2 \
	se_random:615:8 se_random:616:8 se_random:617:2 \
	se_random_errors:618:8 se_random_errors:619:8 se_random_errors:620:2

# Process interlock of a job that exports and writes its record back, with its soft output
# held past the record, and with its record held
TOP_CI_RUNS += se_interlock:631:8 se_interlock:632:2

TOP_PERF_RUNS += se_perf_6144:31:8 se_perf_512:32:8 se_db_perf_6144:33:8 se_db_perf_512:34:8 \
	se_lm_perf_6144:35:8 se_lm_perf_512:36:8 se_lm_db_perf_6144:37:8 se_lm_db_perf_512:38:8 \
	se_wb_perf_6144:39:8 se_perf_measure_6144:40:2 se_perf_measure_512:41:2 \
	se_db_perf_measure_6144:42:2 se_db_perf_measure_512:43:2 se_lm_perf_measure_6144:44:2 \
	se_lm_perf_measure_512:45:2 se_lm_db_perf_measure_6144:46:2 se_lm_db_perf_measure_512:47:2

# A read-out stopped by its watchdog after its walk, with its last soft-output response held
TOP_CI_RUNS += se_abort_after_walk:641:8 se_abort_after_walk:642:2

# Global resets of one cycle, at power-up from random state and three times in traffic
TOP_CI_RUNS += reset_one_cycle:681:8 reset_one_cycle:682:8 reset_one_cycle:683:8 \
	reset_one_cycle:684:8 reset_one_cycle:685:8 reset_one_cycle:686:8 reset_one_cycle:687:8 \
	reset_one_cycle:688:8 reset_one_cycle:689:2 reset_one_cycle:690:2 reset_one_cycle:691:2 \
	reset_one_cycle:692:2

# Read-out stopped by a write error while other writes of the job wait for their responses
TOP_CI_RUNS += ro_stop_writeback_output_error:651:8 ro_stop_writeback_output_error:652:2 \
	ro_stop_export_output_error:653:8 ro_stop_export_output_error:654:2 \
	ro_stop_soft_error_header:655:8 ro_stop_soft_error_header:656:2 \
	ro_stop_output_error_header:657:8 ro_stop_output_error_header:658:2 \
	ro_stop_writes_pending:659:8 ro_stop_writes_pending:660:2 \
	ro_stop_output_error_both:661:8 ro_stop_output_error_both:662:2

# Random export traffic with faults where an export job's DMA_WRITE_ERROR record went out
# before its soft-output responses
TOP_CI_RUNS += se_random_errors:1018:8 se_random_errors:1020:8 se_random_errors:1023:8 \
	se_random_errors:1031:8 se_random_errors:1039:8 se_random_errors:1018:2 se_random_errors:1020:2

# Read-out stopped by a decoded-output error and then by its watchdog, with a record or
# soft-output response held until long after its TIMEOUT
TOP_CI_RUNS += ro_stop_watchdog_record:671:8 ro_stop_watchdog_record:672:2 \
	ro_stop_watchdog_soft:673:8 ro_stop_watchdog_soft:674:2

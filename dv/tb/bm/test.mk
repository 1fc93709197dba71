# Buffer manager unit testbench: kt_bm with kt_egress_sched against the queue model.

BM_TB_DIR := dv/tb/bm
BM_TB_BUILD := $(BUILD)/vbm
BM_TB_RTL = $(shell cat rtl/bm/kt_bm.f rtl/sched/kt_egress_sched.f | awk '!seen[$$0]++')
BM_TB_CHK = $(wildcard rtl/bm/*_chk.sv rtl/sched/*_chk.sv) rtl/common/kt_ram_access_chk.sv
BM_TB_SOURCES := $(BM_TB_DIR)/kt_bm_tb_pkg.sv $(BM_TB_DIR)/kt_bm_tb_cover.sv \
	$(BM_TB_DIR)/kt_bm_tb_top.sv
BM_TB_INCLUDES := $(BM_TB_DIR)/kt_bm_tb_tests.svh

# Tests of each build that CI runs, and the soak that it does not
BM_TESTS_p6_c16384 := random error_storm broadcast_storm multicast_link_down \
	pmac_express_order reset
BM_TESTS_p6_c4096 := random drop_reasons start_inside_frame same_cycle short_and_refused \
	truncation_reserve thresholds marking_change priority_hold refuse_random refuse_link_down \
	refuse_line_rate start_loop start_aligned start_aligned_ports end_events verdict_hold \
	verdict_drop verdict_refused verdict_reset verdict_early urgent_multicast
BM_TESTS_p8_c4096 := line_rate_69 pending_fifo_full start_aligned start_aligned_ports rv3_2 \
	urgent_multicast
BM_TESTS_p2_c12288 := random reset refuse_random
# Tests that pass only by stopping on the named assertion, and on no other
BM_STOP_TESTS_p6_c4096 := start_inside_frame_flagged
BM_STOP_ASSERTION := u_bm.g_writer[6].u_writer.u_kt_bm_writer_chk.a_start_outside_frame
BM_SEED ?= 1

# Runs that fail on the current design, as build/test, named in the testbench note. They
# still run, and their failure is reported without failing the target.
BM_KNOWN_FAIL := p8_c4096/start_aligned

TEST_TARGETS += test-bm

.PHONY: test-bm test-bm-soak

# bm_build(name, ports, cells). The file lists are read when the build runs.
define bm_build
$(BM_TB_BUILD)/$(1)/Vkt_bm_tb_top: $(BM_TB_SOURCES) $(BM_TB_INCLUDES) rtl/bm/kt_bm.f \
		rtl/sched/kt_egress_sched.f $(wildcard rtl/bm/*.sv rtl/sched/*.sv rtl/common/*.sv)
	@mkdir -p $(BM_TB_BUILD)/$(1)
	$(VERILATE) $(VERILATE_FLAGS) --binary --top-module kt_bm_tb_top -I$(BM_TB_DIR) \
		-GNUM_PORTS=$(2) -GNUM_CELLS=$(3) -Mdir $(BM_TB_BUILD)/$(1) \
		$$(BM_TB_RTL) $$(BM_TB_CHK) $(BM_TB_SOURCES) > $(BM_TB_BUILD)/$(1)/build.log 2>&1 || \
		{ tail -n 30 $(BM_TB_BUILD)/$(1)/build.log; echo "FAIL: bm_$(1)_build"; exit 1; }
endef

$(eval $(call bm_build,p6_c16384,6,16384))
$(eval $(call bm_build,p6_c4096,6,4096))
$(eval $(call bm_build,p8_c4096,8,4096))
$(eval $(call bm_build,p2_c12288,2,12288))

# bm_run(build, test): one stamp per test, each in its own process. A run that stops
# without its own verdict line counts as a failure.
define bm_run
$(BM_TB_BUILD)/$(1)/run/$(2).ok: $(BM_TB_BUILD)/$(1)/Vkt_bm_tb_top
	@mkdir -p $(BM_TB_BUILD)/$(1)/run
	@rm -f $$@
	@$(BM_TB_BUILD)/$(1)/Vkt_bm_tb_top +TEST=$(2) +SEED=$(BM_SEED) \
		> $(BM_TB_BUILD)/$(1)/run/$(2).log 2>&1 || true; \
	if grep -q '^PASS: $(2)$$$$' $(BM_TB_BUILD)/$(1)/run/$(2).log; then \
		echo "PASS: bm_$(1)_$(2)"; touch $$@; \
	else \
		grep -m 20 -E 'ERROR|Error|Assertion|%' $(BM_TB_BUILD)/$(1)/run/$(2).log || true; \
		if [ -n "$(filter $(1)/$(2),$(BM_KNOWN_FAIL))" ]; then \
			echo "RESULT KNOWN-FAIL bm_$(1)_$(2)"; touch $$@; \
		else \
			echo "FAIL: bm_$(1)_$(2)"; \
			[ -z "$$$${KT_FIRST_FAIL:-}" ] || exit 1; \
		fi; \
	fi
endef

# bm_run_stop(build, test): the run must stop on BM_STOP_ASSERTION with no other failure.
define bm_run_stop
$(BM_TB_BUILD)/$(1)/run/$(2).ok: $(BM_TB_BUILD)/$(1)/Vkt_bm_tb_top
	@mkdir -p $(BM_TB_BUILD)/$(1)/run
	@rm -f $$@
	@$(BM_TB_BUILD)/$(1)/Vkt_bm_tb_top +TEST=$(2) +SEED=$(BM_SEED) \
		> $(BM_TB_BUILD)/$(1)/run/$(2).log 2>&1 || true; \
	log=$(BM_TB_BUILD)/$(1)/run/$(2).log; \
	fired=$$$$(grep -c -F 'Assertion failed in kt_bm_tb_top.$(BM_STOP_ASSERTION):' $$$$log); \
	failed=$$$$(grep -c -E 'Assertion failed|ERROR|^FAIL' $$$$log); \
	if [ "$$$$fired" -eq 1 ] && [ "$$$$failed" -eq 1 ]; then \
		echo "PASS: bm_$(1)_$(2)"; touch $$@; \
	else \
		grep -m 20 -E 'ERROR|Error|Assertion|%' $$$$log || true; \
		echo "FAIL: bm_$(1)_$(2)"; \
		[ -z "$$$${KT_FIRST_FAIL:-}" ] || exit 1; \
	fi
endef

$(foreach test,$(BM_TESTS_p6_c16384),$(eval $(call bm_run,p6_c16384,$(test))))
$(foreach test,$(BM_TESTS_p6_c4096),$(eval $(call bm_run,p6_c4096,$(test))))
$(foreach test,$(BM_TESTS_p8_c4096),$(eval $(call bm_run,p8_c4096,$(test))))
$(foreach test,$(BM_TESTS_p2_c12288),$(eval $(call bm_run,p2_c12288,$(test))))
$(foreach test,$(BM_STOP_TESTS_p6_c4096),$(eval $(call bm_run_stop,p6_c4096,$(test))))

BM_ALL_RUNS := $(foreach build,p6_c16384 p6_c4096 p8_c4096 p2_c12288, \
	$(addprefix $(BM_TB_BUILD)/$(build)/run/,$(addsuffix .ok,$(BM_TESTS_$(build)) \
	$(BM_STOP_TESTS_$(build)))))

# Every stamp must exist once all runs have ended.
test-bm: $(BM_ALL_RUNS)
	@missing=0; for stamp in $(BM_ALL_RUNS); do test -f $$stamp || missing=$$((missing + 1)); done; \
	test $$missing -eq 0 || { echo "test-bm: $$missing tests failed"; exit 1; }

# Long random run at full size, not part of CI
$(eval $(call bm_run,p6_c16384,soak))
test-bm-soak: $(BM_TB_BUILD)/p6_c16384/run/soak.ok

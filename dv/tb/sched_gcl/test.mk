# Gate control list testbench: one port's list with the schedule clock, against the
# testbench's own expansion of the lists into timed entries.

SCHED_GCL_TB_DIR := $(BUILD)/vsched_gcl
SCHED_GCL_TB_RTL := rtl/common/kt_pkg.sv rtl/common/kt_time_if.sv rtl/common/kt_ram_1r1w.sv \
	rtl/sched/kt_egress_sched_pkg.sv rtl/sched/kt_egress_sched_clock.sv rtl/sched/kt_egress_sched_lookahead.sv \
	rtl/sched/kt_egress_sched_walker.sv rtl/sched/kt_egress_sched_gcl.sv
SCHED_GCL_TB_CHK := rtl/sched/kt_egress_sched_gcl_chk.sv rtl/sched/kt_egress_sched_ram_chk.sv \
	rtl/common/kt_ram_access_chk.sv
SCHED_GCL_TB_SOURCES := dv/tb/sched_gcl/kt_sched_gcl_tb.sv
SCHED_GCL_TB_TESTS := plain short_sum long_sum exact_sum zero short halves halves_end switchover hold_first hold_bound hold_past errors stop step \
	random workload horizon clock zero_hold zero_hold_285 zero_run zero_ends zero_switch all_zero \
	all_zero_running

# The default depth runs every test, the smallest depth all but the workload and horizon,
# whose lists do not depend on the depth. The stream list, built at the default depth, runs
# the tests of intervals of zero and a few others, without their HOLD.
SCHED_GCL_TB_BUILDS := d256 d16 stream
SCHED_GCL_TB_PARAMS_d256 := -GGCL_DEPTH=256
SCHED_GCL_TB_PARAMS_d16 := -GGCL_DEPTH=16
SCHED_GCL_TB_PARAMS_stream := -GGCL_DEPTH=256 -GSTREAM_LIST=1
SCHED_GCL_TB_TESTS_d256 := $(SCHED_GCL_TB_TESTS)
SCHED_GCL_TB_TESTS_d16 := $(filter-out workload horizon,$(SCHED_GCL_TB_TESTS))
SCHED_GCL_TB_TESTS_stream := plain zero switchover stop random zero_ends zero_switch all_zero \
	all_zero_running
SCHED_GCL_TB_SEEDS := 1 2 3

# Tests that fail on the current design, named in the scheduler note. They still run, and
# their failure is reported without failing the target.
SCHED_GCL_TB_KNOWN_FAIL :=

TEST_TARGETS += test-sched_gcl

.PHONY: test-sched_gcl

sched_gcl_tb_dir = $(SCHED_GCL_TB_DIR)_$(1)

define sched_gcl_tb_build
$(call sched_gcl_tb_dir,$(1))/Vkt_sched_gcl_tb: $(SCHED_GCL_TB_RTL) $(SCHED_GCL_TB_CHK) \
		$(SCHED_GCL_TB_SOURCES) dv/tb/sched_gcl/kt_sched_gcl_tb_tests.svh
	mkdir -p $(call sched_gcl_tb_dir,$(1))
	$(VERILATE) $(VERILATE_FLAGS) --binary --top-module kt_sched_gcl_tb $(SCHED_GCL_TB_PARAMS_$(1)) \
		-Mdir $(call sched_gcl_tb_dir,$(1)) +incdir+dv/tb/sched_gcl $(SCHED_GCL_TB_RTL) \
		$(SCHED_GCL_TB_CHK) $(SCHED_GCL_TB_SOURCES)
endef
$(foreach build,$(SCHED_GCL_TB_BUILDS),$(eval $(call sched_gcl_tb_build,$(build))))

# Each test runs in its own process. The random test runs over several seeds.
test-sched_gcl: $(foreach build,$(SCHED_GCL_TB_BUILDS),$(call sched_gcl_tb_dir,$(build))/Vkt_sched_gcl_tb)
	@failed=0; \
	for build in $(SCHED_GCL_TB_BUILDS); do \
		dir=$(SCHED_GCL_TB_DIR)_$$build; \
		case $$build in d256) tests="$(SCHED_GCL_TB_TESTS_d256)";; d16) tests="$(SCHED_GCL_TB_TESTS_d16)";; \
			*) tests="$(SCHED_GCL_TB_TESTS_stream)";; esac; \
		for test in $$tests; do \
			seeds=1; [ $$test = random ] && seeds="$(SCHED_GCL_TB_SEEDS)"; \
			for seed in $$seeds; do \
				name=sched_gcl_$${build}_$$test; [ $$test = random ] && name=$${name}_s$$seed; \
				log=$$dir/$$test.$$seed.log; \
				if $$dir/Vkt_sched_gcl_tb +test=$$test +seed=$$seed +verilator+rand+reset+2 \
						> $$log 2>&1 && grep -q '^TEST PASSED' $$log; then \
					echo "PASS: $$name ($$(grep -m1 '^RESULT' $$log | cut -d: -f2-))"; \
				else \
					case " $(SCHED_GCL_TB_KNOWN_FAIL) " in \
					*" $$test "*) \
						echo "RESULT KNOWN-FAIL $$name";; \
					*) \
						echo "FAIL: $$name"; \
						failed=$$((failed + 1));; \
					esac; \
					grep -m 12 -E 'ERROR|Error|Assert|%|FAILED' $$log | sed 's/^/    /' || true; \
				fi; \
				grep '^HORIZON' $$log | sed 's/^/    /' || true; \
			done; \
		done; \
	done; \
	test $$failed -eq 0

# LINT
# The list of one port at the ends of the depth range, until the scheduler instantiates it.
SCHED_GCL_LINT_DEPTHS := 16 256
LINT_TARGETS += $(addprefix lint-verilator-sched_gcl-,$(SCHED_GCL_LINT_DEPTHS)) \
	$(addprefix lint-slang-sched_gcl-,$(SCHED_GCL_LINT_DEPTHS))

lint-verilator-sched_gcl-%:
	$(VERILATOR) --lint-only -Wall rtl/top/kt_switch.vlt $(SCHED_GCL_TB_RTL) $(SCHED_GCL_TB_CHK) \
		--top-module kt_egress_sched_gcl -GGCL_DEPTH=$*

lint-slang-sched_gcl-%:
	$(SLANG) -q $(SCHED_GCL_TB_RTL) $(SCHED_GCL_TB_CHK) --top kt_egress_sched_gcl -G GCL_DEPTH=$*

# Time unit testbench: the clock, bus, marks and pps against a model of the window's rules,
# the two-step FIFO, the lock bits and resets.

TIME_TB_DIR := $(BUILD)/vtime
TIME_TB_RTL = $(shell cat rtl/time/kt_time.f)
TIME_TB_CHK := rtl/time/kt_time_chk.sv
TIME_TB_SOURCES := dv/tb/time/kt_time_tb.sv
TIME_TB_TESTS := clock rate step pps fifo round_robin lock reset rollover

# Tests that fail on the current design, named in the time note. They still run, and their
# failure is reported without failing the target.
TIME_TB_KNOWN_FAIL :=

TEST_TARGETS += test-time

.PHONY: test-time

$(TIME_TB_DIR)/Vkt_time_tb: rtl/time/kt_time.f $(wildcard rtl/time/kt_time*.sv) \
		rtl/common/kt_pkg.sv rtl/common/kt_reg_if.sv rtl/common/kt_time_if.sv \
		rtl/common/kt_two_step_if.sv $(TIME_TB_SOURCES) dv/tb/time/kt_time_tb_tests.svh
	mkdir -p $(TIME_TB_DIR)
	$(VERILATE) $(VERILATE_FLAGS) --binary --top-module kt_time_tb -Mdir $(TIME_TB_DIR) \
		+incdir+dv/tb/time $(TIME_TB_RTL) $(TIME_TB_CHK) $(TIME_TB_SOURCES)

# Each test runs in its own process, so an assertion that stops one does not hide the rest.
test-time: $(TIME_TB_DIR)/Vkt_time_tb
	@failed=0; \
	for test in $(TIME_TB_TESTS); do \
		log=$(TIME_TB_DIR)/$$test.log; \
		if $(TIME_TB_DIR)/Vkt_time_tb +test=$$test +verilator+rand+reset+2 > $$log 2>&1 \
				&& grep -q '^TEST PASSED' $$log; then \
			echo "PASS: time_$$test"; \
		else \
			case " $(TIME_TB_KNOWN_FAIL) " in \
			*" $$test "*) \
				echo "RESULT KNOWN-FAIL time_$$test";; \
			*) \
				echo "FAIL: time_$$test"; \
				failed=$$((failed + 1));; \
			esac; \
			grep -m 12 -E 'ERROR|Error|Assert|%|FAILED' $$log | sed 's/^/    /' || true; \
		fi; \
		[ -z "$${KT_FIRST_FAIL:-}" ] || [ $$failed -eq 0 ] || break; \
	done; \
	test $$failed -eq 0

# LINT
# The unit alone, at the port counts of the shipped builds, until the top instantiates it.
TIME_LINT_PORTS := 2 6 8
LINT_TARGETS += $(addprefix lint-verilator-time-,$(TIME_LINT_PORTS)) \
	$(addprefix lint-slang-time-,$(TIME_LINT_PORTS))

lint-verilator-time-%:
	$(VERILATOR) --lint-only -Wall rtl/time/kt_time_lint.vlt -f rtl/time/kt_time.f \
		--top-module kt_time -GNUM_PORTS=$*

lint-slang-time-%:
	$(SLANG) -q --allow-toplevel-iface-ports -f rtl/time/kt_time.f --top kt_time -G NUM_PORTS=$*

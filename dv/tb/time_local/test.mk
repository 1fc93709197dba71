# Local time testbench: C++ model of the core clock and its marks against one kt_time_local.

TIME_LOCAL_TB_DIR := $(BUILD)/vmm/tb_time_local
TIME_LOCAL_TB_BIN := $(TIME_LOCAL_TB_DIR)/Vkt_time_local_tb_top
TIME_LOCAL_TB_SOURCES := rtl/common/kt_pkg.sv rtl/common/kt_sync.sv rtl/time/kt_time_local_pkg.sv \
	rtl/time/kt_time_local.sv rtl/time/kt_time_local_chk.sv dv/tb/time_local/kt_time_local_tb_top.sv
TIME_LOCAL_TB_CPP := dv/tb/time_local/kt_time_local_tb.cpp

TEST_TARGETS += test-time_local

# Tests that fail on the current design, listed in the README's known issues. They still
# run, and their failure is reported without failing the target.
TIME_LOCAL_KNOWN_FAIL := wide_-115.0ppm_4.70ns

.PHONY: test-time_local test-time_local-sweep test-time_local-wide
$(TIME_LOCAL_TB_BIN): $(TIME_LOCAL_TB_SOURCES) $(TIME_LOCAL_TB_CPP)
	mkdir -p $(TIME_LOCAL_TB_DIR)
	$(VERILATE) $(VERILATE_FLAGS) --cc --exe --build -Mdir $(TIME_LOCAL_TB_DIR) \
		--top-module kt_time_local_tb_top $(TIME_LOCAL_TB_SOURCES) $(abspath $(TIME_LOCAL_TB_CPP)) \
		-CFLAGS "-std=c++17"

# Each test runs in its own process. $(1) is the extra option of the run.
define time_local_run
	@passed=0; failed=0; known=0; \
	for test in $$($(TIME_LOCAL_TB_BIN) --list $(1)); do \
		if $(TIME_LOCAL_TB_BIN) $(1) --test=$$test > $(TIME_LOCAL_TB_DIR)/$$test.log 2>&1; then \
			passed=$$((passed + 1)); grep -E '^PASS' $(TIME_LOCAL_TB_DIR)/$$test.log || true; \
		elif [[ " $(TIME_LOCAL_KNOWN_FAIL) " == *" $$test "* ]]; then \
			known=$$((known + 1)); grep -m 20 -vE '^ ' $(TIME_LOCAL_TB_DIR)/$$test.log || true; \
			echo "RESULT KNOWN-FAIL test-time_local-$$test"; \
		else \
			failed=$$((failed + 1)); grep -m 20 -vE '^ ' $(TIME_LOCAL_TB_DIR)/$$test.log || true; \
			echo "FAIL $$test"; \
		fi; \
	done; \
	echo "$@: $$passed passed, $$failed failed, $$known known failures"; \
	test $$((passed + failed + known)) -gt 0 && test $$failed -eq 0
endef

test-time_local: $(TIME_LOCAL_TB_BIN)
	$(call time_local_run,)

# More clock offsets and phases, outside the CI test set
test-time_local-sweep: $(TIME_LOCAL_TB_BIN)
	$(call time_local_run,--sweep)

# Clocks up to 200 ppm apart in steps of 5 ppm, outside the CI test set
test-time_local-wide: $(TIME_LOCAL_TB_BIN)
	$(call time_local_run,--wide)

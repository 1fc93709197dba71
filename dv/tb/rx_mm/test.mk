# Receive MAC Merge testbench: C++ harness driving the unit against the MAC Merge model.

RX_MM_TB_DIR := $(BUILD)/vmm/tb_rx_mm
RX_MM_TB_BIN := $(RX_MM_TB_DIR)/Vkt_rx_mm_tb_top
# checkers from their own file list where the unit has one
RX_MM_TB_CHK := $(if $(wildcard rtl/rx_mm/kt_rx_mm_chk.f),$(shell cat rtl/rx_mm/kt_rx_mm_chk.f), \
	$(wildcard rtl/rx_mm/*_chk.sv) rtl/common/kt_async_fifo_chk.sv)
RX_MM_TB_SOURCES := $(shell cat rtl/rx_mm/kt_rx_mm.f 2>/dev/null) $(RX_MM_TB_CHK) \
	dv/tb/rx_mm/kt_rx_mm_tb_top.sv
RX_MM_TB_CPP := dv/tb/rx_mm/kt_rx_mm_tb.cpp dv/model/mm/kt_mm_tx.cpp dv/model/mm/kt_mm_rx.cpp \
	dv/model/mm/kt_mm_link.cpp dv/model/common/kt_frame.cpp
MM_MODEL_TEST_DIR := $(BUILD)/vmm/mm_model
MM_MODEL_SOURCES := dv/model/mm/kt_mm_model_test.cpp dv/model/mm/kt_mm_tx.cpp dv/model/mm/kt_mm_rx.cpp \
	dv/model/mm/kt_mm_link.cpp dv/model/common/kt_frame.cpp

TEST_TARGETS += test-mm_model test-rx_mm

.PHONY: test-mm_model test-rx_mm test-rx_mm-sweep

# The model's own loopback and fault checks, without any RTL
test-mm_model: $(MM_MODEL_SOURCES) $(wildcard dv/model/*/*.h)
	mkdir -p $(MM_MODEL_TEST_DIR)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model/common -Idv/model/mm $(MM_MODEL_SOURCES) -lz \
		-o $(MM_MODEL_TEST_DIR)/kt_mm_model_test
	$(MM_MODEL_TEST_DIR)/kt_mm_model_test

# A missing file list fails the build, so the test fails while the unit is missing
$(RX_MM_TB_BIN): rtl/rx_mm/kt_rx_mm.f $(RX_MM_TB_SOURCES) $(RX_MM_TB_CPP) $(wildcard dv/model/*/*.h)
	mkdir -p $(RX_MM_TB_DIR)
	$(VERILATE) $(VERILATE_FLAGS) --cc --exe --build -Mdir $(RX_MM_TB_DIR) --top-module kt_rx_mm_tb_top \
		-f rtl/rx_mm/kt_rx_mm.f $(RX_MM_TB_CHK) \
		dv/tb/rx_mm/kt_rx_mm_tb_top.sv $(abspath $(RX_MM_TB_CPP)) \
		-CFLAGS "-std=c++17 -I$(abspath dv/model/common) -I$(abspath dv/model/mm)" -LDFLAGS -lz

# Tests that fail on the current design, listed in the README's known issues. They still
# run, and their failure is reported without failing the target.
RX_MM_KNOWN_FAIL :=

# Each test runs in its own process, so an assertion that stops one does not hide the rest.
# $(1) is the extra option of the run.
define rx_mm_run
	@passed=0; failed=0; known=0; \
	for test in $$($(RX_MM_TB_BIN) --list $(1)); do \
		if $(RX_MM_TB_BIN) $(1) --test=$$test > $(RX_MM_TB_DIR)/$$test.log 2>&1; then \
			passed=$$((passed + 1)); grep -E '^(PASS|  )' $(RX_MM_TB_DIR)/$$test.log || true; \
		elif [[ " $(RX_MM_KNOWN_FAIL) " == *" $$test "* ]]; then \
			known=$$((known + 1)); grep -m 20 -vE '^(- |[0-9]+ passed)' $(RX_MM_TB_DIR)/$$test.log || true; \
			echo "RESULT KNOWN-FAIL test-rx_mm-$$test"; \
		else \
			failed=$$((failed + 1)); grep -m 20 -vE '^(- |[0-9]+ passed)' $(RX_MM_TB_DIR)/$$test.log || true; \
			echo "FAIL $$test"; \
		fi; \
		[ -z "$${KT_FIRST_FAIL:-}" ] || [ $$failed -eq 0 ] || break; \
	done; \
	echo "$@: $$passed passed, $$failed failed, $$known known failures"; \
	test $$((passed + failed + known)) -gt 0 && test $$failed -eq 0
endef

test-rx_mm: $(RX_MM_TB_BIN)
	$(call rx_mm_run,)

# Longer sweep, outside the CI test set
test-rx_mm-sweep: $(RX_MM_TB_BIN)
	$(call rx_mm_run,--sweep)

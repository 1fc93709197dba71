# Transmit MAC Merge testbench: C++ harness driving the unit, checked by the MAC Merge model.

TX_MM_TB_DIR := $(BUILD)/vmm/tb_tx_mm
TX_MM_TB_BIN := $(TX_MM_TB_DIR)/Vkt_tx_mm_tb_top
# checkers from their own file list where the unit has one
TX_MM_TB_CHK := $(if $(wildcard rtl/tx_mm/kt_tx_mm_chk.f),$(shell cat rtl/tx_mm/kt_tx_mm_chk.f), \
	$(wildcard rtl/tx_mm/*_chk.sv) rtl/common/kt_async_fifo_chk.sv)
TX_MM_TB_SOURCES := $(shell cat rtl/tx_mm/kt_tx_mm.f 2>/dev/null) $(TX_MM_TB_CHK) \
	dv/tb/tx_mm/kt_tx_mm_tb_top.sv
TX_MM_TB_CPP := dv/tb/tx_mm/kt_tx_mm_tb.cpp dv/model/mm/kt_mm_tx.cpp dv/model/mm/kt_mm_rx.cpp \
	dv/model/mm/kt_mm_link.cpp dv/model/common/kt_frame.cpp

TEST_TARGETS += test-tx_mm

.PHONY: test-tx_mm test-tx_mm-sweep
$(TX_MM_TB_BIN): rtl/tx_mm/kt_tx_mm.f $(TX_MM_TB_SOURCES) $(TX_MM_TB_CPP) $(wildcard dv/model/*/*.h)
	mkdir -p $(TX_MM_TB_DIR)
	$(VERILATE) $(VERILATE_FLAGS) --cc --exe --build -Mdir $(TX_MM_TB_DIR) --top-module kt_tx_mm_tb_top \
		-f rtl/tx_mm/kt_tx_mm.f $(TX_MM_TB_CHK) \
		dv/tb/tx_mm/kt_tx_mm_tb_top.sv $(abspath $(TX_MM_TB_CPP)) \
		-CFLAGS "-std=c++17 -I$(abspath dv/model/common) -I$(abspath dv/model/mm)" -LDFLAGS -lz

# Tests that fail on the current design, listed in the README's known issues. They still
# run, and their failure is reported without failing the target.
TX_MM_KNOWN_FAIL :=

# Each test runs in its own process, so an assertion that stops one does not hide the rest.
# $(1) is the extra option of the run.
define tx_mm_run
	@passed=0; failed=0; known=0; \
	for test in $$($(TX_MM_TB_BIN) --list $(1)); do \
		if $(TX_MM_TB_BIN) $(1) --test=$$test > $(TX_MM_TB_DIR)/$$test.log 2>&1; then \
			passed=$$((passed + 1)); grep -E '^(PASS|  )' $(TX_MM_TB_DIR)/$$test.log || true; \
		elif [[ " $(TX_MM_KNOWN_FAIL) " == *" $$test "* ]]; then \
			known=$$((known + 1)); grep -m 20 -vE '^(- |[0-9]+ passed)' $(TX_MM_TB_DIR)/$$test.log || true; \
			echo "RESULT KNOWN-FAIL test-tx_mm-$$test"; \
		else \
			failed=$$((failed + 1)); grep -m 20 -vE '^(- |[0-9]+ passed)' $(TX_MM_TB_DIR)/$$test.log || true; \
			echo "FAIL $$test"; \
		fi; \
		[ -z "$${KT_FIRST_FAIL:-}" ] || [ $$failed -eq 0 ] || break; \
	done; \
	echo "$@: $$passed passed, $$failed failed, $$known known failures"; \
	test $$((passed + failed + known)) -gt 0 && test $$failed -eq 0
endef

test-tx_mm: $(TX_MM_TB_BIN)
	$(call tx_mm_run,)

# Longer sweep, outside the CI test set
test-tx_mm-sweep: $(TX_MM_TB_BIN)
	$(call tx_mm_run,--sweep)

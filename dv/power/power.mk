# Flop toggles per core cycle at full and light load, against the power target.

# The simulator of the test flow counts no toggles, so this build calls Verilator itself,
# like the coverage builds. The switch is built as it is taped out, with every array over
# 4,096 bits in RAM macros (KT_ASAP7_MACROS), so the macro models' contents are not counted
# as flops.
POWER_DIR := dv/power
POWER_BUILD := $(BUILD)/power
POWER_BIN := $(POWER_BUILD)/kt_tb
POWER_TARGET ?= 15
POWER_MACROS := $(wildcard rtl/common/macros/*.sv)
POWER_DEFINES := +define+KT_ASAP7_MACROS -GNUM_PORTS=6 -GNUM_CELLS=16384

# Set to power when the target is missed and the miss is listed in the README's known issues
POWER_KNOWN_FAIL :=

# Sources that hold no flop of the design
POWER_SKIP := rtl/common/macros/* *_chk.sv dv/*

# FLOP LIST
# Verilator's own elaboration gives every variable written under a clock edge. The list is
# kept per instance, and the toggle build counts only the lines that declare a flop.
$(POWER_BUILD)/tree/Vkt_switch.tree.json: $(TOP_RTL) rtl/kt_switch.f $(POWER_MACROS)
	@mkdir -p $(POWER_BUILD)/tree
	$(VERILATOR) --json-only -Wno-fatal -Wno-lint -Wno-style --top-module kt_switch \
		$(POWER_DEFINES) -f rtl/kt_switch.f $(POWER_MACROS) -Mdir $(POWER_BUILD)/tree \
		> $(POWER_BUILD)/tree/log 2>&1 || { tail -n 20 $(POWER_BUILD)/tree/log; exit 1; }

$(POWER_BUILD)/flops.txt: $(POWER_BUILD)/tree/Vkt_switch.tree.json $(POWER_DIR)/kt_power_flops.py
	python3 $(POWER_DIR)/kt_power_flops.py --tree $< \
		--meta $(POWER_BUILD)/tree/Vkt_switch.tree.meta.json $(foreach pattern,$(POWER_SKIP),--skip '$(pattern)') \
		--flops $@ --config $(POWER_BUILD)/flops.vlt

# TOGGLE BUILD
# The common -O2 would override OPT_FAST and OPT_SLOW, as in the coverage builds. Every
# generated file loads a precompiled header of about 100 MB, which took half a second of
# processor time per file, so the files are made ten times larger than in the coverage
# builds. The bound checkers are left out to shorten the build, and test-top runs them on
# the same kinds of traffic. A flop wider than the width limit would get no points, and the
# report fails on it.
POWER_FLAGS := $(filter-out -CFLAGS "-O2" $(SIM_JOBS),$(VERILATE_FLAGS)) $(BUILD_JOBS) --coverage-toggle \
	--coverage-max-width 8192 --output-split 50000 --output-split-cfuncs 1000 \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

$(POWER_BIN): $(POWER_BUILD)/flops.txt $(TOP_RTL) $(TOP_TB_SOURCES) $(TOP_MODEL_SOURCES) \
		$(TOP_HEADERS) rtl/kt_switch.f
	@mkdir -p $(POWER_BUILD)/obj
	$(VERILATOR) $(POWER_FLAGS) $(POWER_BUILD)/flops.vlt --cc --exe --build --top-module kt_switch \
		$(POWER_DEFINES) -Mdir $(POWER_BUILD)/obj -o ../kt_tb -f rtl/kt_switch.f $(POWER_MACROS) \
		$(addprefix $(CURDIR)/,$(TOP_TB_SOURCES) $(TOP_MODEL_SOURCES)) \
		-CFLAGS "-std=c++17 $(TOP_INCLUDES) -DKT_NUM_PORTS=6 -DKT_NUM_CELLS=16384" \
		-LDFLAGS -lz > $(POWER_BUILD)/build.log 2>&1 && echo "power_build: $$SECONDS s" || \
		{ grep -m 30 -E 'Error|error' $(POWER_BUILD)/build.log; echo "FAIL: power_build"; exit 1; }

# RUNS
# power_run(load): one process per load, checked like a top-level run
define power_run
$(POWER_BUILD)/run/power_$(1).ok: $(POWER_BIN)
	@mkdir -p $(POWER_BUILD)/run
	@rm -f $$@ $(POWER_BUILD)/run/power_$(1)/toggles*.dat
	@$(POWER_BIN) --test power_$(1) --seed 1 --cases $(TOP_CASES) --out $(POWER_BUILD)/run \
		> $(POWER_BUILD)/run/power_$(1).log 2>&1 && \
		dv/scripts/check_pcap.sh $(POWER_BUILD)/run/power_$(1) >> $(POWER_BUILD)/run/power_$(1).log 2>&1 && \
		echo "PASS: power_$(1) ($$$$SECONDS s)" && touch $$@ || \
		{ grep -m 20 -E 'ERROR|Error|Assertion|%|bad FCS' $(POWER_BUILD)/run/power_$(1).log; \
		echo "FAIL: power_$(1)"; }
endef
$(foreach load,full light,$(eval $(call power_run,$(load))))

# A failed run leaves no stamp, and the target then fails without a report
POWER_RUNS := $(POWER_BUILD)/run/power_full.ok $(POWER_BUILD)/run/power_light.ok

# REPORT
# Exit 3 of the report is a miss of the target, which passes only while it is listed
.PHONY: power power-report
POWER_REPORT = python3 $(POWER_DIR)/kt_power_report.py --flops $(POWER_BUILD)/flops.txt \
	--full $(POWER_BUILD)/run/power_full --light $(POWER_BUILD)/run/power_light \
	--target $(POWER_TARGET) --out $(POWER_BUILD)/report.rst

power: $(POWER_RUNS)
	@status=0; for stamp in $^; do test -f $$stamp || status=1; done; \
	[ $$status -ne 0 ] || $(POWER_REPORT) || status=$$?; \
	if [ $$status -eq 0 ]; then echo "RESULT PASS power"; \
	elif [ $$status -eq 3 ] && [ -n "$(filter power,$(POWER_KNOWN_FAIL))" ]; then \
		echo "RESULT KNOWN-FAIL power"; \
	else echo "RESULT FAIL power"; exit 1; fi

power-report:
	@$(POWER_REPORT)

# CI
# The target prints its own RESULT line, so it joins test directly rather than through
# result-power, and its build starts with the other long jobs.
test: power
long-first: $(POWER_BIN)

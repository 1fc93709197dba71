# Gate-level checks of the smallest build, gatesyn's netlist in Poppy (outside CI).

GLS_DIR := $(BUILD)/gls
GLS_PORTS := 2
GLS_CELLS := 4096
GLS_PARAMS := NUM_PORTS=$(GLS_PORTS) NUM_CELLS=$(GLS_CELLS)
GLS_THREADS ?= $(SYNTH_THREADS)
GLS_TEST ?= smoke
GLS_NETLIST := $(GLS_DIR)/syn/kt_switch.v
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MACRO_MODELS := $(wildcard rtl/common/macros/*.sv)
GLS_RESET_TB := dv/gls/kt_gls_reset_tb.sv

GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GLS_CELL_DIR)/empty.v

.PHONY: gls gls-synth gls-top gls-reset

gls:
	@failed=0; \
	for target in gls-top gls-reset; do \
		if $(MAKE) --no-print-directory $$target; then \
			echo "RESULT PASS $$target"; \
		else \
			echo "RESULT FAIL $$target"; failed=$$((failed + 1)); \
		fi; \
	done; \
	test $$failed -eq 0

gls-synth: $(GLS_NETLIST)

# The synthesis script of make synth, at the smallest size.
$(GLS_NETLIST): $(shell cat $(SYNTH_FILELIST)) $(SYNTH_SDC) tools/synth.tcl tools/synth_units.tcl
	mkdir -p $(GLS_DIR)/syn
	SYN_TOP=kt_switch SYN_FILELIST=$(SYNTH_FILELIST) SYN_SDC=$(SYNTH_SDC) \
		SYN_PARAMS="$(GLS_PARAMS)" SYN_OUT=$(GLS_DIR)/syn SYN_UNITS="$(SYNTH_UNITS)" \
		SYN_THREADS=$(GLS_THREADS) SYN_EFFORT=$(SYNTH_EFFORT) \
		gatesyn tools/synth.tcl > $(GLS_DIR)/syn/synth.log 2>&1 || \
		{ tail -20 $(GLS_DIR)/syn/synth.log; exit 1; }
	cat $(GLS_DIR)/syn/units.txt

# Bound checkers name RTL signals, so the netlist builds run without them.
$(GLS_DIR)/top/kt_tb: $(GLS_NETLIST) $(GLS_MACRO_MODELS) $(TOP_TB_SOURCES) $(TOP_MODEL_SOURCES) \
		$(TOP_HEADERS)
	mkdir -p $(GLS_DIR)/top
	$(VERILATE) $(VERILATE_FLAGS) --cc --exe --build --top-module kt_switch \
		-Wno-lint -Wno-style -Mdir $(GLS_DIR)/top/obj -o ../kt_tb \
		$(GLS_CELL_MODELS) $(GLS_MACRO_MODELS) $(GLS_NETLIST) \
		$(addprefix $(CURDIR)/,$(TOP_TB_SOURCES) $(TOP_MODEL_SOURCES)) \
		-CFLAGS "-std=c++17 $(TOP_INCLUDES) -DKT_NUM_PORTS=$(GLS_PORTS) \
		-DKT_NUM_CELLS=$(GLS_CELLS) -O1" -LDFLAGS -lz > $(GLS_DIR)/top/build.log 2>&1 || \
		{ grep -m 30 -E 'Error|error' $(GLS_DIR)/top/build.log; exit 1; }

gls-top: $(GLS_DIR)/top/kt_tb
	mkdir -p $(GLS_DIR)/top/run
	/usr/bin/time -f "gls-top: %e s" $(GLS_DIR)/top/kt_tb --test $(GLS_TEST) --seed 1 \
		--cases $(TOP_CASES) --out $(GLS_DIR)/top/run/$(GLS_TEST) \
		> $(GLS_DIR)/top/run/$(GLS_TEST).log 2>&1 || \
		{ tail -20 $(GLS_DIR)/top/run/$(GLS_TEST).log; exit 1; }
	dv/scripts/check_pcap.sh $(GLS_DIR)/top/run/$(GLS_TEST) >> $(GLS_DIR)/top/run/$(GLS_TEST).log 2>&1
	grep -E '^(smoke|express latency|cpu port)' $(GLS_DIR)/top/run/$(GLS_TEST).log || true
	@echo "PASS: $@"

# Four states from time 0: no -initreg, no --x-initial, so every flop and macro word is X.
gls-reset: $(GLS_NETLIST) $(GLS_MACRO_MODELS) $(GLS_RESET_TB)
	mkdir -p $(GLS_DIR)/reset
	poppy sim -nospecify -DKT_NETLIST --top kt_gls_reset_tb --cache $(GLS_DIR)/reset/cache \
		$(GLS_CELL_MODELS) $(GLS_MACRO_MODELS) $(GLS_NETLIST) $(GLS_RESET_TB) \
		> $(GLS_DIR)/reset/run.log 2>&1 || { grep -E 'MISS|FAIL|rror' $(GLS_DIR)/reset/run.log | head -30; exit 1; }
	grep -q '^RESET X CHECK PASSED' $(GLS_DIR)/reset/run.log
	grep '^RESET X CHECK' $(GLS_DIR)/reset/run.log
	@echo "PASS: $@"

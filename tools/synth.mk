# Synthesis of the full-size switch at the ASAP7 slow corner (gatesyn, tools/synth.tcl).

SYNTH_DIR := $(BUILD)/syn
SYNTH_FILELIST := rtl/kt_switch.f
SYNTH_SDC := syn/kt_switch.sdc
SYNTH_PARAMS := NUM_PORTS=6 NUM_CELLS=16384
SYNTH_UNITS := kt_rx_mm kt_tx_mm kt_port_ctl kt_classifier kt_fdb kt_bm kt_egress_sched kt_host kt_time
SYNTH_THREADS ?= $(JOBS)
SYNTH_EFFORT ?= 2
SYNTH_RESETS := core_rst_n xgmii_rx_rst_n xgmii_tx_rst_n
SYNTH_REPORTS := run.json synth.log results.txt cells.txt memories.txt endpoints.txt paths.txt \
	estimate.txt units.txt units_failing_registers.txt units_failing.txt clocks.txt \
	crossings.txt resets.txt

# The reports of an earlier run are removed first, so that the verdict reads only this one.
# tools/synth_check.py fails on negative slack, a clock not reached or reaching no register,
# a failing endpoint, a failed constraint, a non-zero exit of gatesyn and a missing or
# unparsed report, and prints each unit's margin.
.PHONY: synth
synth:
	mkdir -p $(SYNTH_DIR)
	rm -f $(addprefix $(SYNTH_DIR)/,$(SYNTH_REPORTS))
	SYN_TOP=kt_switch SYN_FILELIST=$(SYNTH_FILELIST) SYN_SDC=$(SYNTH_SDC) \
		SYN_PARAMS="$(SYNTH_PARAMS)" SYN_OUT=$(SYNTH_DIR) SYN_UNITS="$(SYNTH_UNITS)" \
		SYN_THREADS=$(SYNTH_THREADS) SYN_EFFORT=$(SYNTH_EFFORT) SYN_RESETS="$(SYNTH_RESETS)" \
		gatesyn --run-record $(SYNTH_DIR)/run.json tools/synth.tcl 2>&1 | tee $(SYNTH_DIR)/synth.log
	-cat $(SYNTH_DIR)/units.txt
	python3 tools/synth_check.py $(SYNTH_DIR)
	@echo "PASS: $@"

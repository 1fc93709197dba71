# Synthesis of the full-size switch at the ASAP7 slow corner (gatesyn, tools/synth.tcl).

SYNTH_DIR := $(BUILD)/syn
SYNTH_FILELIST := rtl/kt_switch.f
SYNTH_SDC := syn/kt_switch.sdc
SYNTH_PARAMS := NUM_PORTS=6 NUM_CELLS=16384
SYNTH_UNITS := kt_rx_mm kt_tx_mm kt_port_ctl kt_classifier kt_fdb kt_bm kt_egress_sched kt_host kt_time
SYNTH_THREADS ?= $(JOBS)
SYNTH_EFFORT ?= 2

.PHONY: synth
synth:
	mkdir -p $(SYNTH_DIR)
	SYN_TOP=kt_switch SYN_FILELIST=$(SYNTH_FILELIST) SYN_SDC=$(SYNTH_SDC) \
		SYN_PARAMS="$(SYNTH_PARAMS)" SYN_OUT=$(SYNTH_DIR) SYN_UNITS="$(SYNTH_UNITS)" \
		SYN_THREADS=$(SYNTH_THREADS) SYN_EFFORT=$(SYNTH_EFFORT) \
		gatesyn tools/synth.tcl 2>&1 | tee $(SYNTH_DIR)/synth.log
	cat $(SYNTH_DIR)/units.txt
	@echo "PASS: $@"

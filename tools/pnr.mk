# Layout of each unit: synthesis (gatesyn, tools/pnr_synth.tcl), placement and routing under
# the OpenROAD flow scripts run by laypnr, the figures of the routed design
# (tools/pnr_report.tcl) and the equivalence of the routed netlist with its RTL (eqcheck).

include syn/layout/units.mk

PNR_DIR := $(BUILD)/pnr
PNR_THREADS ?= 3
PNR_EFFORT ?= 2
PNR_EQ_WALL ?= 3600
PNR_ROUTER := $(shell command -v laypnr)
PNR_NLDM = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_LIBS = $(addprefix $(PNR_NLDM)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
PNR_MACRO_LIBS = $(addprefix $(PNR_NLDM)/,fakeram7_256x256.lib fakeram7_2048x39.lib \
	fakeram7_256x32.lib fakeregfile_128x64.lib)

pnr_work = $(abspath $(PNR_DIR)/$(1))
pnr_flow_logs = $(call pnr_work,$(1))/flow/logs/asap7/$(1)/base
pnr_flow_results = $(call pnr_work,$(1))/flow/results/asap7/$(1)/base
pnr_flow_reports = $(call pnr_work,$(1))/flow/reports/asap7/$(1)/base

# The unit targets are pattern rules, which make skips for names listed as phony.
.PHONY: pnr
pnr: $(addprefix pnr-,$(LAYOUT_UNITS))

# Each layout reports one result line; the checks run even where routing missed.
pnr-%:
	@status=0; \
	$(MAKE) --no-print-directory pnr-synth-$* pnr-route-$* || status=1; \
	$(MAKE) --no-print-directory pnr-check-$* || status=1; \
	$(MAKE) --no-print-directory pnr-eq-$* || status=1; \
	if [ $$status = 0 ]; then echo "RESULT PASS pnr-$*"; else echo "RESULT FAIL pnr-$*"; exit 1; fi

# SYNTHESIS
# The RTL is taken from a commit (PNR_COMMIT, the last one by default), never from
# edits in the work tree, and the commit is kept beside the netlist.
PNR_COMMIT ?= HEAD

pnr-synth-%:
	rm -rf $(PNR_DIR)/$*/src $(PNR_DIR)/$*/syn
	mkdir -p $(PNR_DIR)/$*/src/tree $(PNR_DIR)/$*/syn
	git rev-parse $(PNR_COMMIT) > $(PNR_DIR)/$*/src/commit
	git archive $$(cat $(PNR_DIR)/$*/src/commit) rtl | tar -x -C $(PNR_DIR)/$*/src/tree
	grep '\.sv$$' $(PNR_DIR)/$*/src/tree/$(LAYOUT_FILES_$*) | sed 's|^|$(PNR_DIR)/$*/src/tree/|' > $(PNR_DIR)/$*/src/unit.f
	python3 syn/layout/flat_ports.py --unit $* --filelist $(PNR_DIR)/$*/src/unit.f \
		--source $(PNR_DIR)/$*/src/tree/$(LAYOUT_SOURCE_$*) --name $*_flat \
		-o $(PNR_DIR)/$*/src/$*_flat.sv $(addprefix --param ,$(LAYOUT_PARAMS_$*)) \
		$(addprefix --interface-param ,$(LAYOUT_INTERFACE_PARAMS_$*))
	{ cat $(PNR_DIR)/$*/src/unit.f; echo $(PNR_DIR)/$*/src/$*_flat.sv; } > $(PNR_DIR)/$*/src/files.f
	TMPDIR=/tmp PNR_TOP=$*_flat PNR_FILELIST=$(PNR_DIR)/$*/src/files.f PNR_SDC=syn/layout/$*.sdc \
		PNR_OUT=$(PNR_DIR)/$*/syn PNR_THREADS=$(PNR_THREADS) PNR_EFFORT=$(PNR_EFFORT) \
		gatesyn tools/pnr_synth.tcl > $(PNR_DIR)/$*/syn/synth.log 2>&1
	grep 'FLOW-040' $(PNR_DIR)/$*/syn/synth.log

# PLACEMENT AND ROUTING
# A fresh flow folder each time: the flow redoes every stage on each call in any case.
pnr-route-%:
	rm -rf $(PNR_DIR)/$*/flow
	mkdir -p $(PNR_DIR)/$*/flow
	date +%s > $(PNR_DIR)/$*/flow/start
	cd $(PNR_DIR)/$*/flow && env -u MAKEFLAGS -u MAKELEVEL TMPDIR=/tmp \
		make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/layout/$*/config.mk) \
		WORK_HOME=$(call pnr_work,$*)/flow FLOW_HOME=$(FLOW_HOME) \
		OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_THREADS) \
		SYNTH_NETLIST_FILES=$(call pnr_work,$*)/syn/$*_flat.v \
		$(call pnr_flow_logs,$*)/6_report.log $(call pnr_flow_results,$*)/6_final.v \
		> $(call pnr_work,$*)/flow/flow.log 2>&1
	date +%s > $(PNR_DIR)/$*/flow/end

# FIGURES AND CHECKS
pnr-check-%:
	TMPDIR=/tmp PNR_RESULTS=$(call pnr_flow_results,$*) PNR_REPORTS=$(call pnr_flow_reports,$*) \
		PNR_FIGURES=$(call pnr_work,$*)/figures.txt \
		laypnr -threads $(PNR_THREADS) -exit tools/pnr_report.tcl > $(PNR_DIR)/$*/report.log 2>&1
	echo "minutes $$(( ($$(cat $(PNR_DIR)/$*/flow/end) - $$(cat $(PNR_DIR)/$*/flow/start)) / 60 ))" \
		>> $(PNR_DIR)/$*/figures.txt
	python3 syn/layout/check_layout.py $(PNR_DIR)/$*/figures.txt --clocks $(LAYOUT_CLOCKS_$*)

# EQUIVALENCE
# With two clocks the pulse and crossing rule is off, as the checker cannot follow the
# crossings; they are covered by the constraints and the FIFO proofs instead.
# Where units.mk sets LAYOUT_EQ_X_ANY, an x of the reference (a read past the end of an
# array) may take any value in the netlist, as gatesyn ref asks for the x it finds.
# The checker refuses inputs in its own folder and paths through links, so the
# inputs lie one folder below the real one where it runs.
pnr-eq-%:
	rm -rf $(PNR_DIR)/$*/eq
	mkdir -p $(PNR_DIR)/$*/eq/in
	TMPDIR=/tmp gatesyn ref --top $*_flat --threads $(PNR_THREADS) -D KT_ASAP7_MACROS \
		$(addprefix --lib ,$(PNR_MACRO_LIBS)) \
		--findings $(PNR_DIR)/$*/eq/in/findings.txt \
		-o $(PNR_DIR)/$*/eq/in/ref.v -f $(PNR_DIR)/$*/src/files.f > $(PNR_DIR)/$*/eq/ref.log 2>&1
	cp $(call pnr_flow_results,$*)/6_final.v $(PNR_DIR)/$*/eq/in/routed.v
	cp -r $(PNR_DIR)/$*/syn/stages $(PNR_DIR)/$*/eq/in/stages
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$*_flat'"; \
	  echo "verilog_design2_top: '$*_flat'"; \
	  echo "liberty_files: [$(shell echo $(PNR_LIBS) $(PNR_MACRO_LIBS) | sed 's/ /, /g')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: $(if $(LAYOUT_EQ_X_ANY_$*),dont_care,free)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [$(shell echo $(or $(LAYOUT_CLOCK_PORTS_$*),$(LAYOUT_CLOCKS_$*)) | sed 's/ /, /g')]"; \
	  $(if $(word 2,$(LAYOUT_CLOCKS_$*)),echo "control_rule: off";) \
	  $(if $(LAYOUT_EQ_RESETS_$*),echo "reset: {$(shell echo $(addsuffix : 0,$(LAYOUT_EQ_RESETS_$*)) | sed 's/0 /0, /g')}"; echo "reset_cycles: 2";) \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_THREADS)"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eq.log"; } > $(PNR_DIR)/$*/eq/job.yaml
	cd $(PNR_DIR)/$*/eq && status=0 && \
		{ TMPDIR=/tmp eqcheck --config job.yaml > run.log 2>&1 || status=$$?; } && \
		echo "equivalence exit $$status" | tee result && tail -5 run.log && test $$status = 0

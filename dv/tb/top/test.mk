TOP_DIR := dv/tb/top
TOP_BUILD := $(BUILD)/top
TOP_MODEL_SOURCES := dv/model/switch/kt_switch_model.cpp \
	$(filter-out %_test.cpp,$(wildcard dv/model/mm/*.cpp dv/model/common/*.cpp dv/model/sched/*.cpp \
	dv/model/streams/*.cpp))
TOP_TB_SOURCES := $(TOP_DIR)/kt_tb_main.cpp $(TOP_DIR)/kt_harness.cpp $(TOP_DIR)/kt_tests.cpp \
	$(TOP_DIR)/kt_time_tests.cpp $(TOP_DIR)/kt_gate_tests.cpp $(TOP_DIR)/kt_shaper_tests.cpp \
	$(TOP_DIR)/kt_regs.cpp $(TOP_DIR)/kt_r2_tests.cpp
TOP_TB_SOURCES += $(TOP_DIR)/kt_commit_tests.cpp $(TOP_DIR)/kt_sched_access.cpp \
	$(TOP_DIR)/kt_power_tests.cpp
TOP_TB_SOURCES += $(TOP_DIR)/kt_load_tests.cpp
TOP_TB_SOURCES += $(TOP_DIR)/kt_r2_bound_tests.cpp
TOP_TB_SOURCES += $(TOP_DIR)/kt_stream_tests.cpp
TOP_TB_SOURCES += $(TOP_DIR)/kt_underrun_tests.cpp
TOP_HEADERS := $(wildcard $(TOP_DIR)/*.h dv/model/*/*.h include/*.h)
TOP_RTL := $(shell cat rtl/kt_switch.f rtl/kt_switch_chk.f 2> /dev/null)
# Edges of the gated core clocks, for the port gate test
TOP_PROBES := $(TOP_DIR)/kt_gate_probe.sv
TOP_INCLUDES := -I$(CURDIR)/$(TOP_DIR) -I$(CURDIR)/dv/model/switch -I$(CURDIR)/dv/model/mm \
	-I$(CURDIR)/dv/model/common -I$(CURDIR)/dv/model/sched -I$(CURDIR)/dv/model/streams \
	-I$(CURDIR)/include
TOP_CASES := $(CURDIR)/dv/tests/cases
# The interpreter that Debian's python3-scapy installs for
TOP_PYTHON ?= /usr/bin/python3

# Gate control lists, HOLD and gating
TOP_GATE_TESTS := gate_target gate_target_af3 gate_target_nopreempt gate_target_nopreempt_af3 \
	gate_switchover gate_armed_window gate_refuse_express gate_errors
# The gate target with preemption active and addFragSize 3 runs its 100 schedule cycles in
# CI. The other three run 25 there and 100 in test-top-full, to keep CI's processor time.
TOP_GATE_SHORT := gate_target gate_target_nopreempt gate_target_nopreempt_af3
$(foreach test,$(TOP_GATE_SHORT),$(eval TOP_OPTIONS_$(test) := --cycles 25))
# Shapers and strict priority
TOP_SHAPER_TESTS := shaper_rates shaper_rv2_5 strict_two_classes timed_apply
# Release-2 registers, list shapes, shaper rules and a core reset in mid-schedule
TOP_R2_TESTS := r2_sched_registers r2_gate_shapes r2_shaper_limits r2_shaper_move r2_core_reset \
	r2_gate_wrap r2_marking_waiting r2_priority

# Tests of the default build that CI runs
TOP_TESTS := registers line_rate line_rate_preempt reassembly latency preempt_edges \
	admission link_fault bad_repeater resets forwarding mode_changes smoke \
	reset_bursts core_reset_bursts rx_clock_loss rx_clock_core_reset short_gaps cpu_stream \
	thresholds traps corners verification port_registers host_registers verify_restart_sweep \
	hold_final_sweep runt_burst time_registers time_pps time_rx_stamps time_two_step time_resets \
	time_workload $(TOP_GATE_TESTS) $(TOP_SHAPER_TESTS) $(TOP_R2_TESTS)

# Commit at start: multicast refused on some ports, refusals on every port at once, link down
# and resets during refusals, gates closing at the fit limit
TOP_COMMIT_TESTS := commit_multicast commit_all_ports commit_link_down commit_domain_resets \
	commit_core_reset commit_fit_sweep
TOP_TESTS += $(TOP_COMMIT_TESTS)
TOP_TESTS += load_refusals load_aligned_starts load_shaped_backlog
# A pMAC frame behind express frames released port after port, by GATE_DEFAULT and by lists
TOP_TESTS += underrun_gate_default underrun_gate_lists
TOP_TESTS += hold_bound hold_bound_zero time_two_step_full time_step_uncertain
# Gate list entries of interval zero: one ahead of a window's entry, and a list of nothing else
TOP_TESTS += hold_zero_ahead gate_zero_list
TOP_TESTS += port_gate port_gate_preempt

# Stream path: identification, the table, gates, SDU filter, meter, masks, copies, the
# express latency of a metered stream, counter reads under traffic and a core reset
TOP_STREAM_TESTS := stream_identify stream_table stream_gates stream_rv3_5 stream_sdu \
	stream_meter stream_dr13 stream_mask_ipv stream_copies stream_latency stream_counters \
	stream_core_reset
TOP_TESTS += $(TOP_STREAM_TESTS)

# Tests that fail on the current design, listed in the README's known issues. They still
# run, and their failure is reported without failing the target.
TOP_KNOWN_FAIL :=

# More start states: every flop starts at random values drawn from the seed
TOP_START_SEEDS := 2 3 4 5 6

# top_build(name, ports, cells, streams)
# The last -O1 wins over the -O2 of the common flags: the whole switch compiles in less
# than half the time and simulates as fast. Without a stream count the design's default
# of 1,024 is built.
define top_build
$(TOP_BUILD)/$(1)/kt_tb: $(TOP_RTL) $(TOP_TB_SOURCES) $(TOP_MODEL_SOURCES) $(TOP_HEADERS) \
		rtl/kt_switch.f rtl/kt_switch_chk.f $(TOP_PROBES)
	@mkdir -p $(TOP_BUILD)/$(1)
	$(VERILATE) $(VERILATE_FLAGS) --cc --exe --build --top-module kt_switch \
		-GNUM_PORTS=$(2) -GNUM_CELLS=$(3) $(if $(4),-GNUM_STREAMS=$(4)) \
		-Mdir $(TOP_BUILD)/$(1)/obj -o ../kt_tb -f rtl/kt_switch.f -f rtl/kt_switch_chk.f \
		$(TOP_PROBES) \
		$(addprefix $(CURDIR)/,$(TOP_TB_SOURCES) $(TOP_MODEL_SOURCES)) \
		-CFLAGS "-std=c++17 $(TOP_INCLUDES) -DKT_NUM_PORTS=$(2) -DKT_NUM_CELLS=$(3) \
		$(if $(4),-DKT_NUM_STREAMS=$(4)) -O1" \
		-LDFLAGS -lz > $(TOP_BUILD)/$(1)/build.log 2>&1 || \
		{ grep -m 30 -E 'Error|error' $(TOP_BUILD)/$(1)/build.log; exit 1; }
endef

$(eval $(call top_build,p6_c16384,6,16384))
# The 2-port build has the smallest stream table, so that no build of its own is needed for it
$(eval $(call top_build,p2_c4096,2,4096,64))
$(eval $(call top_build,p8_c16384,8,16384))
$(eval $(call top_build,p8_c4096,8,4096))

# The runs of the default size that CI makes are made in the coverage build of the harness
# (dv/coverage/coverage.mk), which gives each run its verdict with every assertion on and its
# line and branch counts, so no run is made twice. TOP_SIM=plain makes them in the simulator
# build of that size instead, as the mutant rows do, because that build compiles in an eighth
# of the time.
TOP_SIM ?= cov

# Summary lines of a passing run that the target prints
TOP_SUMMARY := ^(line rate|express latency|reassembly|preemption corners|hold sweep|gate |shaper |strict two|timed apply|admission|link fault|bad repeater|smoke|cpu port|reset bursts|core reset bursts|receive clock loss|receive clock and core reset|short gaps|runt burst|cpu stream|thresholds|traps|verification|port registers|host registers|time |commit |r2 |load |stream )

# top_run(build, test, options, run name, coverage): one stamp per run, each in its own
# process. A run passes when the harness says so and the decoder finds every FCS of its
# captures good. With coverage set, the run is made in the coverage build and its counts
# join the pool when it passes or is set aside with its verdict when it fails.
define top_run
$(TOP_BUILD)/$(1)/run/$(4).ok: $(if $(5),$(COV_TOP_BIN),$(TOP_BUILD)/$(1)/kt_tb)
	@mkdir -p $(TOP_BUILD)/$(1)/run $(if $(5),$(COV_DAT) $(COV_BUILD)/failed $(COV_TOP_DIR)/run)
	@rm -f $$@ $(if $(5),$(TOP_BUILD)/$(1)/run/$(4).*.dat $(COV_DAT)/top__$(4).*.dat)
	@if $(if $(5),KT_COV_FILE=$(TOP_BUILD)/$(1)/run/$(4) $(COV_TOP_BIN),$(TOP_BUILD)/$(1)/kt_tb) \
		--test $(2) --seed 1 --cases $(TOP_CASES) --out $(TOP_BUILD)/$(1)/run/$(4) $(3) \
		> $(TOP_BUILD)/$(1)/run/$(4).log 2>&1 && \
		dv/scripts/check_pcap.sh $(TOP_BUILD)/$(1)/run/$(4) >> $(TOP_BUILD)/$(1)/run/$(4).log 2>&1; \
	then \
		grep -E '$(TOP_SUMMARY)' $(TOP_BUILD)/$(1)/run/$(4).log || true; \
		echo "PASS: top_$(1)_$(4)"; touch $$@; \
		$(if $(5),$(call top_counts,$(1),$(4),$(COV_DAT)/top__,pass)) \
	else \
		grep -m 20 -E 'ERROR|Error|Assertion|%|bad FCS' $(TOP_BUILD)/$(1)/run/$(4).log || true; \
		if [ -n "$(filter $(4),$(TOP_KNOWN_FAIL))" ]; then \
			echo "RESULT KNOWN-FAIL top_$(1)_$(4)"; touch $$@; \
			$(if $(5),$(call top_counts,$(1),$(4),$(COV_BUILD)/failed/top__,known)) \
		else \
			echo "FAIL: top_$(1)_$(4)"; \
			$(if $(5),$(call top_counts,$(1),$(4),$(COV_BUILD)/failed/top__,fail)) \
			[ -z "$$$${KT_FIRST_FAIL:-}" ] || exit 1; \
		fi; \
	fi
endef

# top_counts(build, run name, destination prefix, verdict): moves the counts of a coverage
# run and writes the verdict that the coverage report reads
define top_counts
for file in $(TOP_BUILD)/$(1)/run/$(2).*.dat; do \
	if [ -f $$$$file ]; then mv $$$$file $(3)$$$$(basename $$$$file); fi; \
done; \
echo "top $(2) $(4)" > $(COV_TOP_DIR)/run/$(2).status;
endef

# The default size in the simulator build. With TOP_SIM=cov, the coverage makefile defines
# these runs instead.
ifeq ($(TOP_SIM),plain)
$(foreach test,$(TOP_TESTS),$(eval $(call top_run,p6_c16384,$(test),$(TOP_OPTIONS_$(test)),$(test))))
$(foreach seed,$(TOP_START_SEEDS),$(eval $(call top_run,p6_c16384,smoke,--seed $(seed),smoke_seed$(seed))))
endif
$(eval $(call top_run,p2_c4096,smoke,,smoke))
$(eval $(call top_run,p8_c16384,smoke,,smoke))
$(eval $(call top_run,p8_c16384,runt_burst,,runt_burst))
$(eval $(call top_run,p8_c4096,smoke,,smoke))
TOP_STREAM64_TESTS := stream_table stream_rv3_5 stream_sdu
$(foreach test,$(TOP_STREAM64_TESTS),$(eval $(call top_run,p2_c4096,$(test),,$(test))))
$(eval $(call top_run,p6_c16384,line_rate_full,--sizes $(TOP_BUILD)/sizes_full.pcap,line_rate_full))
$(eval $(call top_run,p6_c16384,line_rate_preempt_full,--sizes $(TOP_BUILD)/sizes_full.pcap,line_rate_preempt_full))
$(foreach test,$(TOP_GATE_SHORT),$(eval $(call top_run,p6_c16384,$(test),--cycles 100,$(test)_100)))

# The gate target runs are the longest (5.6 CPU-minutes for the one of 100 schedule cycles
# in the coverage build), so make starts them first and they end with the rest. A run that
# stops at its first failure (KT_FIRST_FAIL, as the mutants run) takes them last instead. It starts with the register test and the first tests that
# compare the port and CPU counters and run verification, where faults of port control and
# the host show, so that few runs are started before one fails.
TOP_LONG_TESTS := $(filter gate_target%,$(TOP_TESTS))
TOP_EARLY_TESTS := $(filter registers forwarding bad_repeater,$(TOP_TESTS))
TOP_SHORT_TESTS := $(filter-out $(TOP_LONG_TESTS) $(TOP_EARLY_TESTS),$(TOP_TESTS))
TOP_ORDER := $(if $(KT_FIRST_FAIL),$(TOP_EARLY_TESTS) $(TOP_SHORT_TESTS) $(TOP_LONG_TESTS), \
	$(TOP_LONG_TESTS) $(TOP_EARLY_TESTS) $(TOP_SHORT_TESTS))
TOP_CI_RUNS := $(addprefix $(TOP_BUILD)/p6_c16384/run/,$(addsuffix .ok,$(TOP_ORDER))) \
	$(foreach seed,$(TOP_START_SEEDS),$(TOP_BUILD)/p6_c16384/run/smoke_seed$(seed).ok) \
	$(TOP_BUILD)/p2_c4096/run/smoke.ok $(TOP_BUILD)/p8_c16384/run/smoke.ok \
	$(TOP_BUILD)/p8_c16384/run/runt_burst.ok \
	$(addprefix $(TOP_BUILD)/p2_c4096/run/,$(addsuffix .ok,$(TOP_STREAM64_TESTS)))
TOP_SIZE_RUNS := $(TOP_BUILD)/p8_c4096/run/smoke.ok
TOP_FULL_RUNS := $(TOP_BUILD)/p6_c16384/run/line_rate_full.ok \
	$(TOP_BUILD)/p6_c16384/run/line_rate_preempt_full.ok \
	$(addprefix $(TOP_BUILD)/p6_c16384/run/,$(addsuffix _100.ok,$(TOP_GATE_SHORT)))

# top_verdict(target, runs): every stamp must exist once all runs have ended
define top_verdict
missing=0; for stamp in $(2); do test -f $$stamp || missing=$$((missing + 1)); done; \
test $$missing -eq 0 || { echo "$(1): $$missing tests failed"; exit 1; }
endef

# top_check(target, runs)
define top_check
$(1): $(2)
	@$$(call top_verdict,$(1),$(2))
endef

.PHONY: test-top test-top-sizes test-top-full
$(eval $(call top_check,test-top,$(TOP_CI_RUNS)))

# CI's make takes the runs as its own prerequisites rather than starting a second make for
# them, because a second make gets only a share of the job slots and ran them two or three
# at a time. The check and its messages are those of test-top.
result-test-top: $(TOP_CI_RUNS)
	@( $(call top_verdict,test-top,$^) ) && echo "RESULT PASS test-top" || \
		{ echo "RESULT FAIL test-top"; exit 1; }

# Outside CI: the remaining corner of the size range, 8 ports with 4,096 cells
$(eval $(call top_check,test-top-sizes,$(TOP_SIZE_RUNS)))

# Outside CI: every size from 64 to 1,522 octets, a millisecond of traffic per port
$(eval $(call top_check,test-top-full,$(TOP_FULL_RUNS)))
$(TOP_BUILD)/sizes_full.pcap: dv/tests/cases/gen_frames.py
	@mkdir -p $(TOP_BUILD)
	$(TOP_PYTHON) dv/tests/cases/gen_frames.py --full --out $(TOP_BUILD)
$(TOP_FULL_RUNS): $(TOP_BUILD)/sizes_full.pcap

TEST_TARGETS += test-top

# The PTP model's own checks against hand-worked values, without any RTL
PTP_MODEL_SOURCES := dv/model/common/kt_ptp_test.cpp dv/model/common/kt_ptp.cpp
.PHONY: test-ptp_model
test-ptp_model: $(PTP_MODEL_SOURCES) dv/model/common/kt_ptp.h
	mkdir -p $(BUILD)/ptp_model
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model/common $(PTP_MODEL_SOURCES) \
		-o $(BUILD)/ptp_model/kt_ptp_test
	$(BUILD)/ptp_model/kt_ptp_test

TEST_TARGETS += test-ptp_model

# The gate list model and pins checker against hand-worked timelines, without any RTL
GCL_MODEL_SOURCES := dv/model/sched/kt_gcl_model_test.cpp dv/model/sched/kt_gcl_model.cpp \
	dv/model/common/kt_ptp.cpp
.PHONY: test-gcl_model
test-gcl_model: $(GCL_MODEL_SOURCES) dv/model/sched/kt_gcl_model.h dv/model/common/kt_ptp.h
	mkdir -p $(BUILD)/gcl_model
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model/common -Idv/model/sched $(GCL_MODEL_SOURCES) \
		-o $(BUILD)/gcl_model/kt_gcl_model_test
	$(BUILD)/gcl_model/kt_gcl_model_test

TEST_TARGETS += test-gcl_model

# The stream path model against the hash rows of the notes, placement draws and
# hand-worked meter, latch and counter cases, and the switch model's use of it, without
# any RTL
STREAM_MODEL_SOURCES := dv/model/streams/kt_stream_model_test.cpp \
	dv/model/streams/kt_stream_model.cpp dv/model/switch/kt_switch_model.cpp \
	dv/model/sched/kt_gcl_model.cpp dv/model/common/kt_ptp.cpp
.PHONY: test-stream_model
test-stream_model: $(STREAM_MODEL_SOURCES) dv/model/streams/kt_stream_model.h \
		dv/model/switch/kt_switch_model.h dv/model/sched/kt_gcl_model.h dv/model/common/kt_ptp.h
	mkdir -p $(BUILD)/stream_model
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model/common -Idv/model/sched -Idv/model/streams \
		-Idv/model/switch -Iinclude $(STREAM_MODEL_SOURCES) -o $(BUILD)/stream_model/kt_stream_model_test
	$(BUILD)/stream_model/kt_stream_model_test

TEST_TARGETS += test-stream_model

# GATE LIST DEPTHS
# Outside CI: gcl_depth runs a list of every entry at 16, 64 and 256 entries, the last on
# the 2-port build of the default depth. CI runs the 16-entry build.
TOP_GCL_DEPTHS := 16 64

define top_gcl_build
$(TOP_BUILD)/p2_gcl$(1)/kt_tb: $(TOP_RTL) $(TOP_TB_SOURCES) $(TOP_MODEL_SOURCES) $(TOP_HEADERS) \
		rtl/kt_switch.f rtl/kt_switch_chk.f $(TOP_PROBES)
	@mkdir -p $(TOP_BUILD)/p2_gcl$(1)
	$(VERILATE) $(VERILATE_FLAGS) --cc --exe --build --top-module kt_switch \
		-GNUM_PORTS=2 -GNUM_CELLS=4096 -GGCL_DEPTH=$(1) -Mdir $(TOP_BUILD)/p2_gcl$(1)/obj \
		-o ../kt_tb -f rtl/kt_switch.f -f rtl/kt_switch_chk.f $(TOP_PROBES) \
		$(addprefix $(CURDIR)/,$(TOP_TB_SOURCES) $(TOP_MODEL_SOURCES)) \
		-CFLAGS "-std=c++17 $(TOP_INCLUDES) -DKT_NUM_PORTS=2 -DKT_NUM_CELLS=4096 \
		-DKT_GCL_DEPTH=$(1) -O1" \
		-LDFLAGS -lz > $(TOP_BUILD)/p2_gcl$(1)/build.log 2>&1 || \
		{ grep -m 30 -E 'Error|error' $(TOP_BUILD)/p2_gcl$(1)/build.log; exit 1; }
endef

$(foreach depth,$(TOP_GCL_DEPTHS),$(eval $(call top_gcl_build,$(depth))))
$(foreach depth,$(TOP_GCL_DEPTHS),$(eval $(call top_run,p2_gcl$(depth),gcl_depth,,gcl_depth)))
$(eval $(call top_run,p2_c4096,gcl_depth,,gcl_depth))

TOP_GCL_RUNS := $(foreach depth,$(TOP_GCL_DEPTHS),$(TOP_BUILD)/p2_gcl$(depth)/run/gcl_depth.ok) \
	$(TOP_BUILD)/p2_c4096/run/gcl_depth.ok

.PHONY: test-top-gcl-sweep test-top-gcl16
$(eval $(call top_check,test-top-gcl-sweep,$(TOP_GCL_RUNS)))
$(eval $(call top_check,test-top-gcl16,$(TOP_BUILD)/p2_gcl16/run/gcl_depth.ok))

TEST_TARGETS += test-top-gcl16

# Line and branch coverage of the RTL under the unit and top-level testbenches, and the
# cover points of the test plan.

# The simulator of the test flow counts no coverage, so these builds call Verilator itself.
# Each bench is built once, with the file lists and flags of its own test build plus
# coverage, and its cover modules bound in.
COV_DIR := dv/coverage
COV_BUILD := $(BUILD)/cov
COV_DAT := $(COV_BUILD)/dat

# The -O2 that the common flags pass to the compiler comes after OPT_FAST and OPT_SLOW on
# its command line and would override both, so it is left out here. The code that runs
# every cycle and the simulator's own library get -O2, and the code that runs once, which
# registers every coverage point, gets -O0. The top-level runs, which make most of CI's
# processor time, took a quarter less time at -O2 than at -O1, for no more compile time.
# Every generated file loads a precompiled header of 80 to 100 MB, at about 0.4 s of
# processor time each, so files are split only at 50,000 statements. Functions are split
# at 1,000, and the files are not grouped, so they still compile in parallel.
COV_VERILATE_FLAGS := $(filter-out -CFLAGS "-O2" $(SIM_JOBS),$(VERILATE_FLAGS)) $(BUILD_JOBS)
COV_FLAGS := $(COV_VERILATE_FLAGS) $(COV_DIR)/kt_cov.vlt --coverage-line --coverage-user \
	--output-split 50000 --output-split-cfuncs 1000 --output-groups 0 \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

# C++ harnesses own their context, so a bound final block writes their counts
COV_HOOK := $(COV_DIR)/kt_cov_dump.sv $(CURDIR)/$(COV_DIR)/kt_cov_dump.cpp
COV_TARGET ?= 90
COV_SUITES := top rx_mm tx_mm fdb classifier bm time time_local sched sched_gcl stream_table \
	stream_end frer

# COVER MODULES
COV_COVER_RX_MM := $(COV_DIR)/kt_cover_rx_mm.sv
COV_COVER_TX_MM := $(COV_DIR)/kt_cover_tx_mm.sv
COV_COVER_BM := $(COV_DIR)/kt_cover_bm.sv
COV_COVER_STREAM_TABLE := $(COV_DIR)/kt_cover_stream_table.sv
COV_COVER_STREAM_END := $(COV_DIR)/kt_cover_stream_end.sv
COV_COVER_FRER := $(COV_DIR)/kt_cover_frer.sv
COV_COVER_SCHED := $(COV_DIR)/kt_cover_sched_gcl.sv
COV_COVER_BM_WRITER := $(COV_DIR)/kt_cover_bm_writer.sv
COV_COVER_TOP := $(COV_COVER_RX_MM) $(COV_COVER_TX_MM) $(COV_COVER_BM) \
	$(COV_DIR)/kt_cover_port_ctl.sv $(COV_DIR)/kt_cover_switch.sv

.PHONY: coverage coverage-report coverage-annotate $(addprefix coverage-,$(COV_SUITES))

# Cover points that no test reaches yet, each listed in the README's known issues. The
# figures and every other point must still pass, and a listed point that is hit fails.
COV_KNOWN_MISS :=

COV_REPORT = python3 $(COV_DIR)/kt_cov_report.py --build $(COV_BUILD) \
	--exclude $(COV_DIR)/exclusions.txt --target $(COV_TARGET) --out $(COV_BUILD)/report.rst \
	--known-miss "$(COV_KNOWN_MISS)" $(wildcard $(COV_DAT)/*.dat)

# The figures pass with known misses: exit 3 of the report
coverage: $(addprefix coverage-,$(COV_SUITES))
	@status=0; $(COV_REPORT) || status=$$?; \
	if [ $$status -eq 0 ]; then echo "RESULT PASS coverage"; \
	elif [ $$status -eq 3 ]; then echo "RESULT PASS coverage-figures"; \
		echo "RESULT KNOWN-FAIL coverage-cover-points"; \
	else echo "RESULT FAIL coverage"; exit 1; fi

coverage-report:
	@$(COV_REPORT)

coverage-annotate:
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat

# cov_keep(bench, run, command, known failures): a passing run adds its counts to the pool. A
# failing run's counts are set aside, and the report lists the run as failed, or as known
# when the bench lists it among its known failures.
define cov_keep
	@mkdir -p $(COV_DAT) $(COV_BUILD)/failed; \
	if $(3); then \
		echo "PASS: cov_$(1)_$(2) ($$$$SECONDS s)"; \
		for file in $(COV_BUILD)/$(1)/run/$(2).dat $(COV_BUILD)/$(1)/run/$(2).*.dat; do \
			test -f $$$$file && mv $$$$file $(COV_DAT)/$(1)__$$$$(basename $$$$file); \
		done; \
		echo "$(1) $(2) pass" > $(COV_BUILD)/$(1)/run/$(2).status; \
	else \
		verdict=fail; [[ " $(4) " != *" $(2) "* ]] || verdict=known; \
		echo "FAIL: cov_$(1)_$(2) ($$$$verdict, $$$$SECONDS s)"; \
		mv $(COV_BUILD)/$(1)/run/$(2).dat $(COV_BUILD)/$(1)/run/$(2).*.dat $(COV_BUILD)/failed/ \
			2> /dev/null || true; \
		echo "$(1) $(2) $$$$verdict" > $(COV_BUILD)/$(1)/run/$(2).status; \
	fi
endef

# TOP-LEVEL HARNESS
# The default size, where every CI test of the harness runs
COV_TOP_DIR := $(COV_BUILD)/top
COV_TOP_BIN := $(COV_TOP_DIR)/p6_c16384/kt_tb

$(COV_TOP_BIN): $(TOP_RTL) $(TOP_TB_SOURCES) $(TOP_MODEL_SOURCES) $(TOP_HEADERS) \
		rtl/kt_switch.f rtl/kt_switch_chk.f $(COV_DIR)/kt_cov_dump.sv $(COV_DIR)/kt_cov_dump.cpp \
		$(COV_COVER_TOP) $(COV_DIR)/kt_cov.vlt $(TOP_PROBES)
	@mkdir -p $(COV_TOP_DIR)/p6_c16384
	$(VERILATOR) $(COV_FLAGS) --cc --exe --build --top-module kt_switch \
		-GNUM_PORTS=6 -GNUM_CELLS=16384 -Mdir $(COV_TOP_DIR)/p6_c16384/obj -o ../kt_tb \
		-f rtl/kt_switch.f -f rtl/kt_switch_chk.f $(COV_COVER_TOP) $(TOP_PROBES) \
		+define+KT_COV_TOP=kt_switch \
		$(COV_HOOK) \
		$(addprefix $(CURDIR)/,$(TOP_TB_SOURCES) $(TOP_MODEL_SOURCES)) \
		-CFLAGS "-std=c++17 $(TOP_INCLUDES) -DKT_NUM_PORTS=6 -DKT_NUM_CELLS=16384" \
		-LDFLAGS -lz > $(COV_TOP_DIR)/p6_c16384/build.log 2>&1 && echo "cov_top_build: $$SECONDS s" || \
		{ grep -m 30 -E 'Error|error' $(COV_TOP_DIR)/p6_c16384/build.log; echo "FAIL: cov_top_build"; exit 1; }

# The runs of test-top at the default size are made in this build, so each one gives its
# verdict and its counts at once (top_run in dv/tb/top/test.mk).
ifeq ($(TOP_SIM),cov)
$(foreach test,$(TOP_TESTS),$(eval $(call top_run,p6_c16384,$(test),$(TOP_OPTIONS_$(test)),$(test),cov)))
$(foreach seed,$(TOP_START_SEEDS), \
	$(eval $(call top_run,p6_c16384,smoke,--seed $(seed),smoke_seed$(seed),cov)))
endif
COV_TOP_RUNS := $(TOP_TESTS) $(addprefix smoke_seed,$(TOP_START_SEEDS))

coverage-top: $(addprefix $(TOP_BUILD)/p6_c16384/run/,$(addsuffix .ok,$(COV_TOP_RUNS)))

# C++ UNIT HARNESSES
# cov_cc_build(bench, top module, sources, C flags, link flags)
define cov_cc_build
$(COV_BUILD)/$(1)/V$(2): $(filter %.sv %.f %.cpp,$(3)) $(COV_DIR)/kt_cov_dump.sv $(COV_DIR)/kt_cov.vlt \
		$(COV_DIR)/kt_cov_dump.cpp $(wildcard dv/model/*/*.h)
	@mkdir -p $(COV_BUILD)/$(1)
	$(VERILATOR) $(COV_FLAGS) --cc --exe --build -Mdir $(COV_BUILD)/$(1) \
		--top-module $(2) +define+KT_COV_TOP=$(2) $(3) $(COV_HOOK) -CFLAGS "$(4)" $(5) \
		> $(COV_BUILD)/$(1)/build.log 2>&1 && echo "cov_$(1)_build: $$$$SECONDS s" || \
		{ grep -m 30 -E 'Error|error' $(COV_BUILD)/$(1)/build.log; echo "FAIL: cov_$(1)_build"; exit 1; }
endef

# cov_cc_suite(bench, binary, known failures): every test that the binary lists, each in its
# own process. A test on the bench's list of known failures that fails is set aside as known.
define cov_cc_suite
coverage-$(1): $(2)
	@mkdir -p $(COV_DAT) $(COV_BUILD)/failed $(COV_BUILD)/$(1)/run
	@rm -f $(COV_BUILD)/$(1)/run/*.dat $(COV_BUILD)/$(1)/run/*.status $(COV_DAT)/$(1)__*
	@tests=$$$$($(2) --list); test -n "$$$$tests" || { echo "FAIL: cov_$(1) lists no test"; exit 1; }; \
	for test in $$$$tests; do \
		run=$(COV_BUILD)/$(1)/run/$$$$test; \
		SECONDS=0; \
		if KT_COV_FILE=$$$$run $(2) --test=$$$$test > $$$$run.log 2>&1; then \
			echo "PASS: cov_$(1)_$$$$test ($$$$SECONDS s)"; echo "$(1) $$$$test pass" > $$$$run.status; \
			for file in $$$$run.*.dat; do \
				test -f $$$$file && mv $$$$file $(COV_DAT)/$(1)__$$$$(basename $$$$file); \
			done; \
		else \
			verdict=fail; [[ " $(3) " != *" $$$$test "* ]] || verdict=known; \
			echo "FAIL: cov_$(1)_$$$$test ($$$$verdict, $$$$SECONDS s)"; echo "$(1) $$$$test $$$$verdict" > $$$$run.status; \
			mv $$$$run.*.dat $(COV_BUILD)/failed/ 2> /dev/null || true; \
		fi; \
	done
endef

$(eval $(call cov_cc_build,rx_mm,kt_rx_mm_tb_top,-f rtl/rx_mm/kt_rx_mm.f $(RX_MM_TB_CHK) \
	$(COV_COVER_RX_MM) dv/tb/rx_mm/kt_rx_mm_tb_top.sv $(abspath $(RX_MM_TB_CPP)),\
	-std=c++17 -I$(abspath dv/model/common) -I$(abspath dv/model/mm),-LDFLAGS -lz))
$(eval $(call cov_cc_suite,rx_mm,$(COV_BUILD)/rx_mm/Vkt_rx_mm_tb_top,$(RX_MM_KNOWN_FAIL)))

$(eval $(call cov_cc_build,tx_mm,kt_tx_mm_tb_top,-f rtl/tx_mm/kt_tx_mm.f $(TX_MM_TB_CHK) \
	$(COV_COVER_TX_MM) dv/tb/tx_mm/kt_tx_mm_tb_top.sv $(abspath $(TX_MM_TB_CPP)),\
	-std=c++17 -I$(abspath dv/model/common) -I$(abspath dv/model/mm),-LDFLAGS -lz))
$(eval $(call cov_cc_suite,tx_mm,$(COV_BUILD)/tx_mm/Vkt_tx_mm_tb_top,$(TX_MM_KNOWN_FAIL)))

# Local time of one XGMII domain against its core clock model
$(eval $(call cov_cc_build,time_local,kt_time_local_tb_top,$(TIME_LOCAL_TB_SOURCES) \
	$(abspath $(TIME_LOCAL_TB_CPP)),-std=c++17,))
$(eval $(call cov_cc_suite,time_local,$(COV_BUILD)/time_local/Vkt_time_local_tb_top,$(TIME_LOCAL_KNOWN_FAIL)))

# Forwarding database at the default size only
$(eval $(call cov_cc_build,fdb,kt_fdb_tb_top,-GNUM_PORTS=6 -f rtl/fdb/kt_fdb.f $(FDB_TB_CHK) \
	dv/tb/fdb/kt_fdb_tb_top.sv $(abspath $(FDB_TB_CPP)),\
	-std=c++17 -DFDB_NUM_PORTS=6 -I$(abspath dv/tb/fdb),))
$(eval $(call cov_cc_suite,fdb,$(COV_BUILD)/fdb/Vkt_fdb_tb_top))

# SV TESTBENCHES
# Their generated main writes the counts to the file named on the command line.
COV_CLS_DIR := $(COV_BUILD)/classifier
$(COV_CLS_DIR)/Vkt_classifier_tb: $(CLS_TB_DEPS) $(COV_DIR)/kt_cov.vlt
	@mkdir -p $(COV_CLS_DIR)
	$(VERILATOR) $(COV_FLAGS) --binary --top-module kt_classifier_tb \
		-GNUM_PORTS=6 -Mdir $(COV_CLS_DIR) -Idv/tb/classifier $(CLS_TB_RTL) $(CLS_TB_CHK) \
		$(CLS_TB_SOURCES) > $(COV_CLS_DIR)/build.log 2>&1 && echo "cov_classifier_build: $$SECONDS s" || \
		{ grep -m 30 -E 'Error|error' $(COV_CLS_DIR)/build.log; echo "FAIL: cov_classifier_build"; exit 1; }

define cov_cls_run
$(COV_CLS_DIR)/run/$(1).status: $(COV_CLS_DIR)/Vkt_classifier_tb
	@mkdir -p $(COV_CLS_DIR)/run
	@rm -f $(COV_CLS_DIR)/run/$(1).dat $(COV_DAT)/classifier__$(1).dat
	$(call cov_keep,classifier,$(1),$(COV_CLS_DIR)/Vkt_classifier_tb +test=$(1) \
		+verilator+rand+reset+2 +verilator+coverage+file+$(COV_CLS_DIR)/run/$(1).dat \
		> $(COV_CLS_DIR)/run/$(1).log 2>&1 && grep -q '^TEST PASSED' $(COV_CLS_DIR)/run/$(1).log,$(CLS_TB_KNOWN_FAIL))
endef
$(foreach test,$(CLS_TB_TESTS),$(eval $(call cov_cls_run,$(test))))

coverage-classifier: $(addprefix $(COV_CLS_DIR)/run/,$(addsuffix .status,$(CLS_TB_TESTS)))

# Time unit bench at the default size
COV_TIME_DIR := $(COV_BUILD)/time
$(COV_TIME_DIR)/Vkt_time_tb: rtl/time/kt_time.f $(wildcard rtl/time/kt_time*.sv) \
		$(TIME_TB_SOURCES) dv/tb/time/kt_time_tb_tests.svh $(COV_DIR)/kt_cov.vlt
	@mkdir -p $(COV_TIME_DIR)
	$(VERILATOR) $(COV_FLAGS) --binary --top-module kt_time_tb -Mdir $(COV_TIME_DIR) \
		+incdir+dv/tb/time $(TIME_TB_RTL) $(TIME_TB_CHK) $(TIME_TB_SOURCES) \
		> $(COV_TIME_DIR)/build.log 2>&1 && echo "cov_time_build: $$SECONDS s" || \
		{ grep -m 30 -E 'Error|error' $(COV_TIME_DIR)/build.log; echo "FAIL: cov_time_build"; exit 1; }

define cov_time_run
$(COV_TIME_DIR)/run/$(1).status: $(COV_TIME_DIR)/Vkt_time_tb
	@mkdir -p $(COV_TIME_DIR)/run
	@rm -f $(COV_TIME_DIR)/run/$(1).dat $(COV_DAT)/time__$(1).dat
	$(call cov_keep,time,$(1),$(COV_TIME_DIR)/Vkt_time_tb +test=$(1) \
		+verilator+rand+reset+2 +verilator+coverage+file+$(COV_TIME_DIR)/run/$(1).dat \
		> $(COV_TIME_DIR)/run/$(1).log 2>&1 && grep -q '^TEST PASSED' $(COV_TIME_DIR)/run/$(1).log)
endef
$(foreach test,$(TIME_TB_TESTS),$(eval $(call cov_time_run,$(test))))

coverage-time: $(addprefix $(COV_TIME_DIR)/run/,$(addsuffix .status,$(TIME_TB_TESTS)))

# Egress scheduler bench with its gate lists, shapers and fit checks
COV_SCHED_DIR := $(COV_BUILD)/sched
$(COV_SCHED_DIR)/Vkt_sched_tb: rtl/sched/kt_egress_sched.f $(wildcard rtl/sched/*.sv) \
		$(SCHED_TB_SOURCES) dv/tb/sched/kt_sched_tb_tests.svh $(COV_DIR)/kt_cov.vlt \
		dv/model/sched/kt_gcl_model.h dv/model/common/kt_ptp.h $(COV_COVER_SCHED)
	@mkdir -p $(COV_SCHED_DIR)
	$(VERILATOR) $(COV_FLAGS) $(SCHED_TB_CFLAGS) --binary --top-module kt_sched_tb \
		-Mdir $(COV_SCHED_DIR) +incdir+dv/tb/sched $(SCHED_TB_RTL) $(SCHED_TB_CHK) $(COV_COVER_SCHED) \
		$(SCHED_TB_SOURCES) \
		> $(COV_SCHED_DIR)/build.log 2>&1 && echo "cov_sched_build: $$SECONDS s" || \
		{ grep -m 30 -E 'Error|error' $(COV_SCHED_DIR)/build.log; echo "FAIL: cov_sched_build"; exit 1; }

define cov_sched_run
$(COV_SCHED_DIR)/run/$(1).status: $(COV_SCHED_DIR)/Vkt_sched_tb
	@mkdir -p $(COV_SCHED_DIR)/run
	@rm -f $(COV_SCHED_DIR)/run/$(1).dat $(COV_DAT)/sched__$(1).dat
	$(call cov_keep,sched,$(1),$(COV_SCHED_DIR)/Vkt_sched_tb +test=$(1) +seed=1 \
		+verilator+coverage+file+$(COV_SCHED_DIR)/run/$(1).dat \
		> $(COV_SCHED_DIR)/run/$(1).log 2>&1 && grep -q '^TEST PASSED' $(COV_SCHED_DIR)/run/$(1).log,$(SCHED_TB_KNOWN_FAIL))
endef
$(foreach test,$(SCHED_TB_TESTS),$(eval $(call cov_sched_run,$(test))))

coverage-sched: $(addprefix $(COV_SCHED_DIR)/run/,$(addsuffix .status,$(SCHED_TB_TESTS)))

# Gate control list bench of one port, at the default depth
COV_SCHED_GCL_DIR := $(COV_BUILD)/sched_gcl
$(COV_SCHED_GCL_DIR)/Vkt_sched_gcl_tb: $(SCHED_GCL_TB_RTL) $(SCHED_GCL_TB_CHK) $(SCHED_GCL_TB_SOURCES) \
		dv/tb/sched_gcl/kt_sched_gcl_tb_tests.svh $(COV_DIR)/kt_cov.vlt
	@mkdir -p $(COV_SCHED_GCL_DIR)
	$(VERILATOR) $(COV_FLAGS) --binary --top-module kt_sched_gcl_tb -Mdir $(COV_SCHED_GCL_DIR) \
		+incdir+dv/tb/sched_gcl $(SCHED_GCL_TB_RTL) $(SCHED_GCL_TB_CHK) $(SCHED_GCL_TB_SOURCES) \
		> $(COV_SCHED_GCL_DIR)/build.log 2>&1 && echo "cov_sched_gcl_build: $$SECONDS s" || \
		{ grep -m 30 -E 'Error|error' $(COV_SCHED_GCL_DIR)/build.log; echo "FAIL: cov_sched_gcl_build"; exit 1; }

define cov_sched_gcl_run
$(COV_SCHED_GCL_DIR)/run/$(1).status: $(COV_SCHED_GCL_DIR)/Vkt_sched_gcl_tb
	@mkdir -p $(COV_SCHED_GCL_DIR)/run
	@rm -f $(COV_SCHED_GCL_DIR)/run/$(1).dat $(COV_DAT)/sched_gcl__$(1).dat
	$(call cov_keep,sched_gcl,$(1),$(COV_SCHED_GCL_DIR)/Vkt_sched_gcl_tb +test=$(1) +seed=1 \
		+verilator+rand+reset+2 +verilator+coverage+file+$(COV_SCHED_GCL_DIR)/run/$(1).dat \
		> $(COV_SCHED_GCL_DIR)/run/$(1).log 2>&1 && grep -q '^TEST PASSED' $(COV_SCHED_GCL_DIR)/run/$(1).log,$(SCHED_GCL_TB_KNOWN_FAIL))
endef
$(foreach test,$(SCHED_GCL_TB_TESTS),$(eval $(call cov_sched_gcl_run,$(test))))

coverage-sched_gcl: $(addprefix $(COV_SCHED_GCL_DIR)/run/,$(addsuffix .status,$(SCHED_GCL_TB_TESTS)))

# Buffer manager bench at 4,096 cells, so the buffer manager is measured at two sizes.
# The bench runs its tests from one initial block, which becomes a single generated
# function of over 100,000 lines. At -O1 it alone took more than 20 minutes to compile,
# so this build compiles its generated code at -O0.
COV_BM_FLAGS := $(subst OPT_FAST=-O2,OPT_FAST=-O0,$(COV_FLAGS))
COV_BM_DIR := $(COV_BUILD)/bm/p6_c4096
$(COV_BM_DIR)/Vkt_bm_tb_top: $(BM_TB_SOURCES) $(BM_TB_INCLUDES) rtl/bm/kt_bm.f $(COV_COVER_BM) \
		$(COV_COVER_BM_WRITER) \
		$(COV_DIR)/kt_cov.vlt \
		rtl/sched/kt_egress_sched.f $(wildcard rtl/bm/*.sv rtl/sched/*.sv rtl/common/*.sv)
	@mkdir -p $(COV_BM_DIR)
	$(VERILATOR) $(COV_BM_FLAGS) --binary --top-module kt_bm_tb_top -I$(BM_TB_DIR) \
		-GNUM_PORTS=6 -GNUM_CELLS=4096 -Mdir $(COV_BM_DIR) $(BM_TB_RTL) $(BM_TB_CHK) \
		$(COV_COVER_BM) $(COV_COVER_BM_WRITER) $(BM_TB_SOURCES) > $(COV_BM_DIR)/build.log 2>&1 && \
		echo "cov_bm_build: $$SECONDS s" || \
		{ tail -n 30 $(COV_BM_DIR)/build.log; echo "FAIL: cov_bm_build"; exit 1; }

define cov_bm_run
$(COV_BUILD)/bm/run/$(1).status: $(COV_BM_DIR)/Vkt_bm_tb_top
	@mkdir -p $(COV_BUILD)/bm/run
	@rm -f $(COV_BUILD)/bm/run/$(1).dat $(COV_DAT)/bm__$(1).dat
	$(call cov_keep,bm,$(1),$(COV_BM_DIR)/Vkt_bm_tb_top +TEST=$(1) +SEED=$(BM_SEED) \
		+verilator+coverage+file+$(COV_BUILD)/bm/run/$(1).dat \
		> $(COV_BUILD)/bm/run/$(1).log 2>&1; grep -q '^PASS: $(1)$$$$' $(COV_BUILD)/bm/run/$(1).log)
endef
$(foreach test,$(BM_TESTS_p6_c4096),$(eval $(call cov_bm_run,$(test))))

coverage-bm: $(addprefix $(COV_BUILD)/bm/run/,$(addsuffix .status,$(BM_TESTS_p6_c4096)))

# STREAM UNIT BENCHES
# Their runs take about a second each, so the whole build is compiled at -O0, which roughly
# halves its compile time.
COV_UNIT_FLAGS := $(subst OPT_GLOBAL=-O2,OPT_GLOBAL=-O0,$(subst OPT_FAST=-O2,OPT_FAST=-O0,$(COV_FLAGS)))

# cov_sv_suite(bench, binary, tests, random tests, seeds, known failures): every test once
# with seed 1, and the random ones over the bench's seeds, as in its own test target.
define cov_sv_suite
$(foreach test,$(3),$(foreach seed,$(if $(filter $(test),$(4)),$(5),1),$(eval \
$(call cov_sv_run,$(1),$(2),$(test),$(seed),$(test)_s$(seed),$(6)))))
coverage-$(1): $(foreach test,$(3),$(foreach seed,$(if $(filter $(test),$(4)),$(5),1),\
	$(COV_BUILD)/$(1)/run/$(test)_s$(seed).status))
endef

# cov_sv_run(bench, binary, test, seed, run, known failures)
define cov_sv_run
$(COV_BUILD)/$(1)/run/$(5).status: $(2)
	@mkdir -p $(COV_BUILD)/$(1)/run
	@rm -f $(COV_BUILD)/$(1)/run/$(5).dat $(COV_DAT)/$(1)__$(5).dat
	$(call cov_keep,$(1),$(5),$(2) +test=$(3) +seed=$(4) +verilator+rand+reset+2 \
		+verilator+coverage+file+$(COV_BUILD)/$(1)/run/$(5).dat \
		> $(COV_BUILD)/$(1)/run/$(5).log 2>&1 && grep -q '^TEST PASSED' $(COV_BUILD)/$(1)/run/$(5).log,$(6))
endef

# Stream table at 64 streams, the size that fills soonest
COV_STREAM_TABLE_DIR := $(COV_BUILD)/stream_table
COV_STREAM_TABLE_BIN := $(COV_STREAM_TABLE_DIR)/Vkt_stream_table_tb
$(COV_STREAM_TABLE_BIN): $(STREAM_TABLE_TB_RTL) $(STREAM_TABLE_TB_CHK) $(STREAM_TABLE_TB_SOURCES) \
		dv/tb/stream_table/kt_stream_table_tb_tests.svh $(COV_COVER_STREAM_TABLE) $(COV_DIR)/kt_cov.vlt
	@mkdir -p $(COV_STREAM_TABLE_DIR)
	$(VERILATOR) $(COV_UNIT_FLAGS) --binary --top-module kt_stream_table_tb -GNUM_STREAMS=64 \
		-Mdir $(COV_STREAM_TABLE_DIR) +incdir+dv/tb/stream_table $(STREAM_TABLE_TB_RTL) \
		$(STREAM_TABLE_TB_CHK) $(COV_COVER_STREAM_TABLE) $(STREAM_TABLE_TB_SOURCES) \
		> $(COV_STREAM_TABLE_DIR)/build.log 2>&1 && echo "cov_stream_table_build: $$SECONDS s" || \
		{ grep -m 30 -E 'Error|error' $(COV_STREAM_TABLE_DIR)/build.log; echo "FAIL: cov_stream_table_build"; exit 1; }
$(eval $(call cov_sv_suite,stream_table,$(COV_STREAM_TABLE_BIN),$(STREAM_TABLE_TB_TESTS),\
	$(STREAM_TABLE_TB_RANDOM),1,$(STREAM_TABLE_TB_KNOWN_FAIL)))

# Stream end pipeline and meter at 64 streams
COV_STREAM_END_DIR := $(COV_BUILD)/stream_end
COV_STREAM_END_BIN := $(COV_STREAM_END_DIR)/Vkt_stream_end_tb
$(COV_STREAM_END_BIN): $(STREAM_END_RTL) $(STREAM_END_CHK) $(STREAM_END_TB_SOURCES) \
		dv/tb/stream_end/kt_stream_end_tb_tests.svh $(COV_COVER_STREAM_END) $(COV_DIR)/kt_cov.vlt
	@mkdir -p $(COV_STREAM_END_DIR)
	$(VERILATOR) $(COV_UNIT_FLAGS) --binary --top-module kt_stream_end_tb -GNUM_STREAMS=64 \
		-Mdir $(COV_STREAM_END_DIR) +incdir+dv/tb/stream_end $(STREAM_END_RTL) $(STREAM_END_CHK) \
		$(COV_COVER_STREAM_END) $(STREAM_END_TB_SOURCES) \
		> $(COV_STREAM_END_DIR)/build.log 2>&1 && echo "cov_stream_end_build: $$SECONDS s" || \
		{ grep -m 30 -E 'Error|error' $(COV_STREAM_END_DIR)/build.log; echo "FAIL: cov_stream_end_build"; exit 1; }
$(eval $(call cov_sv_suite,stream_end,$(COV_STREAM_END_BIN),$(STREAM_END_TB_TESTS),\
	$(STREAM_END_TB_RANDOM),1,$(STREAM_END_TB_KNOWN_FAIL)))

# Sequence generation and recovery
COV_FRER_DIR := $(COV_BUILD)/frer
COV_FRER_BIN := $(COV_FRER_DIR)/Vkt_frer_tb
$(COV_FRER_BIN): $(FRER_TB_RTL) $(FRER_TB_CHK) $(FRER_TB_SOURCES) dv/tb/frer/kt_frer_tb_tests.svh \
		rtl/frer/kt_frer.f $(COV_COVER_FRER) $(COV_DIR)/kt_cov.vlt
	@mkdir -p $(COV_FRER_DIR)
	$(VERILATOR) $(COV_UNIT_FLAGS) --binary --top-module kt_frer_tb -Mdir $(COV_FRER_DIR) \
		+incdir+dv/tb/frer $(FRER_TB_RTL) $(FRER_TB_CHK) $(COV_COVER_FRER) $(FRER_TB_SOURCES) \
		> $(COV_FRER_DIR)/build.log 2>&1 && echo "cov_frer_build: $$SECONDS s" || \
		{ grep -m 30 -E 'Error|error' $(COV_FRER_DIR)/build.log; echo "FAIL: cov_frer_build"; exit 1; }
$(eval $(call cov_sv_suite,frer,$(COV_FRER_BIN),$(FRER_TB_TESTS),$(FRER_TB_RANDOM),\
	1,$(FRER_TB_KNOWN_FAIL)))

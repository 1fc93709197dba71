# Krabi-TSN build and test entry points.

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
BUILD := build
VERILATOR := verilator
SLANG := slang
JOBS ?= $(shell nproc)

# Builds must not add compile jobs to the slots that a parallel make already fills. There,
# a Verilator build takes its jobs from make's job server (BUILD_JOBS), and a simulator
# build, whose compiler's make would otherwise run a job per core, takes one (SIM_JOBS).
# Only a serial make gives a build -j $(JOBS).
BUILD_JOBS := $(if $(filter -j%,$(MAKEFLAGS)),,-j $(JOBS))
SIM_JOBS := -j $(if $(filter -j%,$(MAKEFLAGS)),1,$(JOBS))

# C++ OBJECT CACHE
# Builds of one run share their compiled objects where ccache is installed: the simulator's
# library that every coverage build compiles with the same flags, and the unchanged files of
# a mutant's copy. The cache lives in the build folder, so it needs no HOME. A mutant's make
# inherits the cache and the root of the make above it, so the copy's paths hash as the
# tree's own.
ifneq ($(shell command -v ccache),)
OBJCACHE ?= ccache
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR
endif

include tools/flow.mk
include tools/synth.mk
include tools/pnr.mk

VERILATE_FLAGS := --assert --timing -Wall -Wno-fatal -O2 --x-assign unique --x-initial unique \
	-CFLAGS "-O2" $(SIM_JOBS)

TEST_TARGETS :=
LINT_TARGETS :=
MUTANT_UNITS := rx_mm tx_mm fdb bm sched classifier port_ctl host time time_local sched_gcl bm_commit sched_r2 \
	stream_table stream_end frer bm_verdict sched_stream

.PHONY: all lint test elab elab-switch mutants model clean
all: lint test

include $(sort $(wildcard dv/tb/*/test.mk))
include dv/murphi/model.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk
include dv/power/power.mk
include tools/gls.mk

# Each lint, elaboration and test target reports one RESULT line, which CI counts.
test: $(addprefix result-,$(TEST_TARGETS))

result-%:
	@$(MAKE) --no-print-directory $* && echo "RESULT PASS $*" || { echo "RESULT FAIL $*"; exit 1; }

# LINT
# Each shipped build: the default size and the ends of the port range.
LINT_BUILDS := default ports2 ports8 gcl16
LINT_PARAMS_default :=
LINT_PARAMS_ports2 := -GNUM_PORTS=2 -GNUM_CELLS=4096
LINT_PARAMS_ports8 := -GNUM_PORTS=8
LINT_PARAMS_gcl16 := -GGCL_DEPTH=16
LINT_TARGETS += $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))
lint: $(addprefix result-,$(LINT_TARGETS))

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall rtl/top/kt_switch.vlt -f rtl/kt_switch.f --top-module kt_switch \
		$(LINT_PARAMS_$*)

lint-slang-%:
	$(SLANG) -q -f rtl/kt_switch.f --top kt_switch $(subst -G,-G ,$(LINT_PARAMS_$*))

# ELABORATION
elab: result-elab-switch

elab-switch:
	$(ELAB_CHECK) --top kt_switch -f rtl/kt_switch.f

# MUTANTS
mutants:
	python3 dv/mutants/run.py --units $(MUTANT_UNITS) --jobs $(JOBS) --build $(BUILD)

# CI
# CI names this goal first, so that the longest jobs start at once instead of behind the
# short ones: test-top with its gate target runs, the coverage build of the whole switch
# that its runs wait for, the three proofs of over ten CPU-minutes each and the coverage
# build of the buffer manager, whose one large file compiles for several minutes.
.PHONY: long-first
long-first: result-test-top $(COV_TOP_BIN) $(filter formal-async_fifo-reset \
	formal-classifier-cpu_burst formal-async_fifo-start,$(FORMAL_TARGETS)) \
	$(COV_BM_DIR)/Vkt_bm_tb_top

clean:
	rm -rf $(BUILD)

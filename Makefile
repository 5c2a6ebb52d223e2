# Butterbur-MIMO build, lint and test
SHELL  := /bin/bash
BUILD  ?= build
SEED   ?= 1
PYTHON ?= python3
# cores that taskset and the container leave us
ifndef CORES
CORES  := $(shell nproc)
endif
# set in recipes that run under a make job server, whose tokens then bound every job
JOB_SERVER = $(findstring --jobserver-auth=,$(MAKEFLAGS))
# Under CI the targets start without a token, so a command that is a job of
# its own, or a make that runs its first job on the token it was given, holds
# one for its run.
JOB_TOKEN  = $(if $(JOB_SERVER),$(PYTHON) dv/jobserver.py)
# A job whose peak memory is given waits until the peak fits beside those of
# the running jobs, see Continuous integration in doc/verification.rst:
# $(call memory,peak in GB)
memory = $(if $(1),$(PYTHON) $(CURDIR)/dv/memory.py $(1))

include tools/tools.mk

TOP      := bb_mimo_top
REDUCED  := bb_mimo_top_reduced
RTL_F    := rtl/bb_mimo_top.f
MACRO_F  := rtl/macros/bb_macros.f
LINT_CFG := rtl/bb_lint.vlt
MODEL    := dv/model/bb_model.cpp dv/model/bb_model_dpi.cpp
MACROS   := $(shell sed -n 's/^\(rtl\/macros\/.*\.sv\)$$/\1/p' $(MACRO_F))

.PHONY: all lint test elab synth synth-level synth-ingest synth-regs test-model clean
all: lint test elab

# ---------------------------------------------------------------------------
# lint: Verilator and slang on every shipped build, product and reduced, and
# the C compiler on the register header, all at once. Each part prints its
# messages when it ends, and every part runs even when another one fails.
LINT_VLT   := lint-vlt-$(TOP) lint-vlt-$(REDUCED)
LINT_SLANG := lint-slang-$(TOP) lint-slang-$(REDUCED)
LINT_PARTS := $(LINT_VLT) $(LINT_SLANG) lint-header
.PHONY: $(LINT_PARTS)

lint:
	$(JOB_TOKEN) $(MAKE) --no-print-directory -k $(if $(JOB_SERVER),,-j $(words $(LINT_PARTS))) -O $(LINT_PARTS)

# Verilator's lint runs its whole optimizer on the flattened design and
# writes the C++ to /dev/null. Statement splitting and reordering only
# arrange code for the C++ and warn of nothing, and without them the product
# build lints in a sixth less time. The passes that follow the scheduler,
# which reports the combinational loops, only shape the C++ as well, so they
# are off too (reduced build 73 s of CPU instead of 82 s, product 205 s
# instead of 214 s).
LINT_VLT_FLAGS := -fno-split -fno-reorder -fno-life-post -fno-localize -fno-combine \
  -fno-func-opt -fno-subst -fno-subst-const
# peak memory in GB
LINT_VLT_PEAK_$(TOP)     := 5.6
LINT_VLT_PEAK_$(REDUCED) := 2.7
$(LINT_VLT): lint-vlt-%:
	$(call memory,$(LINT_VLT_PEAK_$*)) verilator --lint-only -Wall $(LINT_VLT_FLAGS) $(LINT_CFG) -f $(RTL_F) -f $(MACRO_F) --top-module $*

$(LINT_SLANG): lint-slang-%:
	slang --top $* -f $(RTL_F) -f $(MACRO_F)

lint-header:
	$(CC) -std=c99 -Wall -Wextra -Werror -fsyntax-only include/bb_mimo_regs.h

# ---------------------------------------------------------------------------
# test: unit benches and top-level tests in the simulator
TAB := $(shell printf '\t')

TEST_NAMES :=

# The C++ model is compiled once into a DPI library, which every run that
# calls it loads, instead of being compiled again in each run.
MODEL_LIB := $(BUILD)/model/bb_model.so
SVDPI_DIR := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
SIM_MODEL  = $(call sim_lib,$(MODEL_LIB))

$(MODEL_LIB): $(MODEL) dv/model/bb_model.h
	mkdir -p $(dir $@)
	$(CXX) -O1 -w -fPIC -shared -I$(SVDPI_DIR) -Idv/model $(MODEL) -o $@

# unit benches, each from a random start state of the units it tests
TEST_NAMES += unit_ram unit_slice unit_output unit_output_props unit_regs unit_front unit_qr unit_qr_exact unit_kbest unit_kbest_k2 unit_kbest_k4_w3 unit_kbest_k8_w5 unit_kbest_k8_w3 unit_lane_units unit_lane unit_lane_k2
unit_init = $(call sim_random_init,$(SEED),$(1))
TEST_CMD_unit_ram      = $(call sim_cmd,dv/ram/bb_ram_tb.f,,bb_ram_tb,$(SEED),+SEED=$(SEED) $(call unit_init,bb_ram_1p bb_ram_1r1w))
TEST_CMD_unit_slice    = $(call sim_cmd,dv/slice/bb_axis_slice_tb.f,,bb_axis_slice_tb,$(SEED),$(call unit_init,bb_axis_slice))
TEST_CMD_unit_output   = $(call sim_cmd,dv/back/bb_output_tb.f,,bb_output_tb,$(SEED),$(call unit_init,bb_output))
TEST_CMD_unit_output_props = $(call sim_cmd,dv/formal/bb_output_formal_tb.f,,bb_output_formal_tb,$(SEED),$(call unit_init,bb_output))
TEST_CMD_unit_regs     = $(call sim_cmd,dv/back/bb_regs_tb.f,,bb_regs_tb,$(SEED),$(call unit_init,bb_regs bb_timebase))
TEST_CMD_unit_front    = $(call sim_cmd,dv/front/front.f,,bb_front_tb,$(SEED),$(call unit_init,bb_ingest bb_chan_mem bb_rotation))
TEST_NAMES += unit_rotation
TEST_CMD_unit_rotation = $(call sim_cmd,dv/front/rotation.f,,bb_rotation_tb,$(SEED),+SEED=$(SEED) $(call unit_init,bb_rotation))
TEST_CMD_unit_qr       = $(PYTHON) dv/qr/qr_ref.py --out $(BUILD)/test/qr && $(call sim_cmd,dv/qr/bb_qr_tb.f,,bb_qr_tb,$(SEED),+CASES=$(BUILD)/test/qr $(call unit_init,bb_qr))
TEST_CMD_unit_qr_exact = $(call sim_cmd,dv/qr_exact/bb_qr_exact_tb.f,$(SIM_MODEL),bb_qr_exact_tb,$(SEED),$(call unit_init,bb_qr))
TEST_CMD_unit_kbest    = mkdir -p $(BUILD)/test/kbest && $(PYTHON) dv/kbest/kbest_cases.py dv/tests/cases/kbest_engine.json $(BUILD)/test/kbest/cases.txt && $(call sim_cmd,dv/kbest/bb_kbest_engine_tb.f,,bb_kbest_engine_tb,$(SEED),+cases=$(BUILD)/test/kbest/cases.txt $(call unit_init,bb_kbest_engine))
# the engine at other sizes: $(call kbest_cmd,name,K,window[,level latency])
kbest_cmd = mkdir -p $(BUILD)/test/$(1) && $(PYTHON) dv/kbest/kbest_cases.py dv/tests/cases/kbest_engine.json $(BUILD)/test/$(1)/cases.txt --k $(2) --window $(3) && $(call sim_cmd,dv/kbest/bb_kbest_engine_tb.f,,bb_kbest_engine_tb,$(SEED),+cases=$(BUILD)/test/$(1)/cases.txt $(call sim_param,K_BEST=$(2) WINDOW=$(3) $(if $(4),LEVEL_LATENCY=$(4))) $(call unit_init,bb_kbest_engine))
# K = 2 runs at the reduced build's level latency
TEST_CMD_unit_kbest_k2    = $(call kbest_cmd,kbest_k2,2,2,10)
TEST_CMD_unit_kbest_k4_w3 = $(call kbest_cmd,kbest_k4_w3,4,3)
TEST_CMD_unit_kbest_k8_w5 = $(call kbest_cmd,kbest_k8_w5,8,5)
TEST_CMD_unit_kbest_k8_w3 = $(call kbest_cmd,kbest_k8_w3,8,3)
TEST_CMD_unit_lane_units = $(call sim_cmd,dv/lane_units/lane_units.f,,bb_lane_units_tb,$(SEED),+cases=dv/tests/cases/lane_llr_traceback.hex $(call unit_init,bb_lane))
TEST_CMD_unit_lane     = $(call sim_cmd,dv/lane/bb_lane_tb.f,$(SIM_MODEL),bb_lane_tb,$(SEED),$(call unit_init,bb_lane))
TEST_CMD_unit_lane_k2  = $(call sim_cmd,dv/lane/bb_lane_tb.f,$(SIM_MODEL),bb_lane_tb,$(SEED),$(call sim_param,K_BEST=2 WINDOW=2 LEVEL_LATENCY=10) $(call unit_init,bb_lane))

# top-level tests
TOP_TESTS := $(shell sed -n 's/^\([a-z_0-9]\+\).*/\1/p' dv/tb/bb_tests.txt)
TEST_NAMES += $(addprefix top_,$(TOP_TESTS))
top_marks = $(shell sed -n 's/^$(1)[[:space:]]\+//p' dv/tb/bb_tests.txt)
top_cmd = $(call memory,$(if $(filter reduced,$(call top_marks,$(1))),0.9,1.1)) $(call sim_cmd,$(RTL_F) $(MACRO_F) dv/tb/bb_tb.f,$(SIM_MODEL),$(if $(filter reduced,$(call top_marks,$(1))),bb_tb_reduced,bb_tb),$(SEED),+TEST=$(1) $(filter +%,$(call top_marks,$(1))) $(if $(filter random-init,$(call top_marks,$(1))),$(call sim_random_init,$(SEED),$(TOP))))
$(foreach test,$(TOP_TESTS),$(eval TEST_CMD_top_$(test) = $$(call top_cmd,$(test))))

# The whole recipe is expanded before it runs, so the folder is made during
# the expansion, ahead of the file function.
$(BUILD)/tests.list: FORCE
	$(shell mkdir -p $(BUILD))
	$(file > $@,# generated by the Makefile)
	$(foreach name,$(TEST_NAMES),$(file >> $@,$(name)$(TAB)$(TEST_CMD_$(name))))

test: tools-check $(BUILD)/tests.list $(MODEL_LIB)
	$(PYTHON) dv/run_suite.py --list $(BUILD)/tests.list --known dv/known_failures.txt \
	  --logs $(BUILD)/test $(if $(ONLY),--only '$(ONLY)') $(if $(JOBS),--jobs $(JOBS))

test-model:
	$(MAKE) -f dv/model/Makefile model-test

# ---------------------------------------------------------------------------
# Verilator: every bench, plain for test-verilator and with line, branch and
# covergroup coverage for coverage. The build is hierarchical, so the
# product's K-best level (bb_kbest_level_product) is verilated and compiled
# once on its own and the sixteen levels of the top-level bench call that one
# library. Without it every level instance adds its own copy of the level's
# C++. dv/bb_sim.vlt keeps the parts of the level out of line.
VLT_DIR   := $(BUILD)/vlt
COV_DIR   := $(BUILD)/coverage
VLT_OPT   ?= -O1
VLT_BLOCK_OPT ?= -O2
VLT_BENCH_OPT ?= -O0
VLT_JOBS  ?= $(if $(filter 1 2 3,$(CORES)),$(CORES),4)
VLT_BUILD_SLOTS ?= $(if $(filter 1,$(CORES)),1,2)
VLT_CORES ?= $(CORES)
VLT_LIMIT ?= 7200
# compiler cache for Verilator's run-time files, shared by every bench of a build folder
VLT_OBJCACHE ?= $(if $(shell command -v ccache 2>/dev/null),ccache)
VLT_FLAGS := --cc --exe --timing --assert --hierarchical -Wno-lint -Wno-style \
  --x-assign fast --x-initial unique dv/bb_sim.vlt
# The coverage counters inside combinational blocks make Verilator see loops
# through the AXI ready signals, which it reports as UNOPTFLAT.
# dv/coverage/coverage.vlt leaves the benches and the bound checkers of dv/
# without line and branch points, which make coverage does not count.
COV_FLAGS := --coverage-line --coverage-user -Wno-UNOPTFLAT dv/coverage/coverage.vlt
COV_LINE_MIN   := 90
COV_BRANCH_MIN := 90
VLT_SOURCES := dv/bb_sim.vlt dv/coverage/coverage.vlt dv/vlt_compile.sh $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.cpp' -o -name '*.h')

# $(call vlt_build,folder,file lists,top,C++ sources,extra options,bench)
# The hierarchical build writes its make file before it makes the folder.
# dv/vlt_compile.sh compiles the hierarchy blocks at VLT_BLOCK_OPT, the rest
# of the design at VLT_OPT and the bench's long coroutines at VLT_BENCH_OPT.
# VLT_OPT_<bench> and VLT_BLOCK_OPT_<bench> override the first two for one bench.
# peak memory in GB of Verilator for the largest benches, and of one compiler call
VLT_PEAK_top           := 5.4
VLT_PEAK_top_reduced   := 4.5
VLT_PEAK_unit_qr       := 4.5
VLT_PEAK_unit_qr_exact := 2.6
VLT_CXX_PEAK           := 1.0
vlt_build = mkdir -p $(1) && $(call memory,$(VLT_PEAK_$(6))) verilator $(VLT_FLAGS) $(5) --top-module $(3) -o $(3) --Mdir $(1) \
  $(foreach list,$(2),-f $(list)) $(4) dv/bb_vlt_main.cpp -CFLAGS -I$(CURDIR)/dv/model \
  -CFLAGS -DBB_VLT_TOP=V$(3) && \
  OBJCACHE="$(call memory,$(VLT_CXX_PEAK))" VLT_OBJCACHE=$(VLT_OBJCACHE) CCACHE_DIR=$(abspath $(BUILD))/ccache dv/vlt_compile.sh $(1) $(3) $(VLT_JOBS) $(or $(VLT_OPT_$(6)),$(VLT_OPT)) \
  $(or $(VLT_BLOCK_OPT_$(6)),$(VLT_BLOCK_OPT)) $(VLT_BENCH_OPT)

# $(call vlt_bench,bench,file lists,top,C++ sources,top parameters)
define vlt_bench
VLT_BENCHES += $(1)
VLT_TOP_$(1) := $(3)
$$(VLT_DIR)/$(1)/$(3): $$(VLT_SOURCES)
	$$(call vlt_build,$$(VLT_DIR)/$(1),$(2),$(3),$(4),$(addprefix -G,$(5)) $$(VLT_DEFINES_$(1)),$(1))
$$(COV_DIR)/$(1)/$(3): $$(VLT_SOURCES)
	$$(call vlt_build,$$(COV_DIR)/$(1),$(2),$(3),$(4),$(addprefix -G,$(5)) $$(VLT_DEFINES_$(1)) $$(COV_FLAGS),$(1))
endef

# The reduced bench is built with its own tests only, see run_test in dv/tb/bb_tb_tests.svh.
VLT_DEFINES_top_reduced := +define+BB_TB_REDUCED_TESTS
# Without Verilator's gate optimization the product bench verilates in a
# third of the time (212 s of one thread against 683 s) and runs about 5%
# slower, so it is built without it (see Verilator builds in doc/verification.rst).
VLT_DEFINES_top := -fno-gate

VLT_BENCHES :=
$(eval $(call vlt_bench,top,$(RTL_F) $(MACRO_F) dv/tb/bb_tb.f,bb_tb,$(MODEL)))
$(eval $(call vlt_bench,top_reduced,$(RTL_F) $(MACRO_F) dv/tb/bb_tb.f,bb_tb_reduced,$(MODEL)))
$(eval $(call vlt_bench,unit_ram,dv/ram/bb_ram_tb.f,bb_ram_tb,))
$(eval $(call vlt_bench,unit_slice,dv/slice/bb_axis_slice_tb.f,bb_axis_slice_tb,))
$(eval $(call vlt_bench,unit_output,dv/back/bb_output_tb.f,bb_output_tb,))
$(eval $(call vlt_bench,unit_output_props,dv/formal/bb_output_formal_tb.f,bb_output_formal_tb,))
$(eval $(call vlt_bench,unit_regs,dv/back/bb_regs_tb.f,bb_regs_tb,))
$(eval $(call vlt_bench,unit_front,dv/front/front.f,bb_front_tb,))
$(eval $(call vlt_bench,unit_rotation,dv/front/rotation.f,bb_rotation_tb,))
$(eval $(call vlt_bench,unit_qr,dv/qr/bb_qr_tb.f,bb_qr_tb,))
$(eval $(call vlt_bench,unit_qr_exact,dv/qr_exact/bb_qr_exact_tb.f,bb_qr_exact_tb,$(MODEL)))
$(eval $(call vlt_bench,unit_kbest,dv/kbest/bb_kbest_engine_tb.f,bb_kbest_engine_tb,))
$(eval $(call vlt_bench,unit_kbest_k2,dv/kbest/bb_kbest_engine_tb.f,bb_kbest_engine_tb,,K_BEST=2 WINDOW=2 LEVEL_LATENCY=10))
$(eval $(call vlt_bench,unit_kbest_k4_w3,dv/kbest/bb_kbest_engine_tb.f,bb_kbest_engine_tb,,K_BEST=4 WINDOW=3))
$(eval $(call vlt_bench,unit_kbest_k8_w5,dv/kbest/bb_kbest_engine_tb.f,bb_kbest_engine_tb,,K_BEST=8 WINDOW=5))
$(eval $(call vlt_bench,unit_kbest_k8_w3,dv/kbest/bb_kbest_engine_tb.f,bb_kbest_engine_tb,,K_BEST=8 WINDOW=3))
$(eval $(call vlt_bench,unit_lane_units,dv/lane_units/lane_units.f,bb_lane_units_tb,))
$(eval $(call vlt_bench,unit_lane,dv/lane/bb_lane_tb.f,bb_lane_tb,$(MODEL)))
$(eval $(call vlt_bench,unit_lane_k2,dv/lane/bb_lane_tb.f,bb_lane_tb,$(MODEL),K_BEST=2 WINDOW=2 LEVEL_LATENCY=10))
VLT_UNITS := $(filter unit_%,$(VLT_BENCHES))

# The unit tests and the four tests of the reduced bench run for far less
# time than their builds take, so those benches compile at VLT_QUICK_OPT
# (-O0) throughout, the product's K-best level in unit_kbest and unit_lane
# included.
VLT_QUICK     := $(VLT_UNITS) top_reduced
VLT_QUICK_OPT ?= -O0
$(foreach bench,$(VLT_QUICK),$(eval VLT_OPT_$(bench) ?= $(VLT_QUICK_OPT))$(eval VLT_BLOCK_OPT_$(bench) ?= $(VLT_QUICK_OPT)))
# Verilator unrolls every loop of up to 64 passes by default, which in these
# benches' checkers and in the K-best level multiplies the C++ several times
# over (unit_lane: 49 MB of bench and 51 MB of level C++ unrolled, 9 and
# 6 MB not) for no gain in their short runs, so their loops stay loops. The
# product bench keeps the unrolling, without which a 4,096-vector test ran
# 2.4 times as long. At -O0 the compiler spends much of its time on each
# file's start, loading the precompiled header (200 MB in the reduced bench)
# and the like, so these benches are written in files of 100,000 statements
# instead of 20,000 (the reduced bench in 179 files instead of 503).
VLT_QUICK_FLAGS ?= --unroll-count 1 --output-split 100000
$(foreach bench,$(VLT_QUICK),$(eval VLT_DEFINES_$(bench) += $(VLT_QUICK_FLAGS)))

# run commands: $(call vlt_run_<test>,build folder,case folder,plusargs)
# timeout stays in the caller's process group (--foreground), so that stopping
# the suite's group stops the tests too.
vlt_bin = timeout --foreground $(VLT_LIMIT) $(1)/$(2)/$(VLT_TOP_$(2)) +verilator+seed+$(SEED)
vlt_run_unit_ram          = $(call vlt_bin,$(1),unit_ram) +SEED=$(SEED) $(3)
vlt_run_unit_slice        = $(call vlt_bin,$(1),unit_slice) $(3)
vlt_run_unit_output       = $(call vlt_bin,$(1),unit_output) $(3)
vlt_run_unit_output_props = $(call vlt_bin,$(1),unit_output_props) $(3)
vlt_run_unit_regs         = $(call vlt_bin,$(1),unit_regs) $(3)
vlt_run_unit_front        = $(call vlt_bin,$(1),unit_front) $(3)
vlt_run_unit_rotation     = $(call vlt_bin,$(1),unit_rotation) +SEED=$(SEED) $(3)
vlt_run_unit_qr           = $(PYTHON) dv/qr/qr_ref.py --out $(2)/qr && $(call vlt_bin,$(1),unit_qr) +CASES=$(2)/qr $(3)
vlt_run_unit_qr_exact     = $(call vlt_bin,$(1),unit_qr_exact) $(3)
vlt_run_unit_kbest        = mkdir -p $(2)/kbest && $(PYTHON) dv/kbest/kbest_cases.py dv/tests/cases/kbest_engine.json $(2)/kbest/cases.txt && $(call vlt_bin,$(1),unit_kbest) +cases=$(2)/kbest/cases.txt $(3)
vlt_kbest = mkdir -p $(2)/$(3) && $(PYTHON) dv/kbest/kbest_cases.py dv/tests/cases/kbest_engine.json $(2)/$(3)/cases.txt --k $(4) --window $(5) && $(call vlt_bin,$(1),unit_$(3)) +cases=$(2)/$(3)/cases.txt
vlt_run_unit_kbest_k2     = $(call vlt_kbest,$(1),$(2),kbest_k2,2,2) $(3)
vlt_run_unit_kbest_k4_w3  = $(call vlt_kbest,$(1),$(2),kbest_k4_w3,4,3) $(3)
vlt_run_unit_kbest_k8_w5  = $(call vlt_kbest,$(1),$(2),kbest_k8_w5,8,5) $(3)
vlt_run_unit_kbest_k8_w3  = $(call vlt_kbest,$(1),$(2),kbest_k8_w3,8,3) $(3)
vlt_run_unit_lane_units   = $(call vlt_bin,$(1),unit_lane_units) +cases=dv/tests/cases/lane_llr_traceback.hex $(3)
vlt_run_unit_lane         = $(call vlt_bin,$(1),unit_lane) $(3)
vlt_run_unit_lane_k2      = $(call vlt_bin,$(1),unit_lane_k2) $(3)
vlt_top_args = $(shell sed -n 's/^$(1)[[:space:]]\+//p' dv/tb/bb_tests.txt)
$(foreach test,$(TOP_TESTS),$(eval vlt_run_top_$(test) = $$(call vlt_bin,$$(1),$(if $(filter reduced,$(call vlt_top_args,$(test))),top_reduced,top)) +TEST=$(test) \
  $$(filter +%,$$(call vlt_top_args,$(test))) $$(if $$(filter random-init,$$(call vlt_top_args,$(test))),+verilator+rand+reset+2) $$(3)))
# Order of the suite, which run_suite.py keeps: the long top-level tests
# first, top_prior_wait (two waits of 65,535 cycles) the longest, then the
# benches with the longest builds (the reduced top and the units, largest
# build first), so that their builds run beside the top-level build, and the
# many short top-level tests last, where they fill the cores to the end.
VLT_LONG  := top_prior_wait top_qr_time_8rx top_mmse_qr_time top_qr_time top_full_rate_8x4 \
  top_mmse_full_rate_8x4 top_full_rate_4096 top_full_rate_qam4096 top_stall_tolerance
VLT_UNITS_BY_BUILD := unit_lane unit_qr_exact unit_kbest_k8_w3 unit_kbest_k8_w5 unit_lane_k2 \
  unit_kbest unit_qr unit_kbest_k4_w3 unit_regs unit_front unit_kbest_k2 unit_lane_units \
  unit_output unit_ram unit_output_props unit_slice
VLT_REDUCED := $(addprefix top_,$(foreach test,$(TOP_TESTS),$(if $(filter reduced,$(call vlt_top_args,$(test))),$(test))))
VLT_TESTS := $(filter $(addprefix top_,$(TOP_TESTS)),$(VLT_LONG)) $(VLT_REDUCED) \
  $(filter $(VLT_UNITS),$(VLT_UNITS_BY_BUILD)) $(filter-out $(VLT_UNITS_BY_BUILD),$(VLT_UNITS)) \
  $(filter-out $(VLT_LONG) $(VLT_REDUCED),$(addprefix top_,$(TOP_TESTS)))
vlt_bench_of = $(if $(filter unit_%,$(1)),$(1),$(if $(filter reduced,$(call vlt_top_args,$(1:top_%=%))),top_reduced,top))

# Suite and build lists: $(call vlt_list,folder,build folder,plusargs of each test,tests)
# run_suite.py starts each bench's build ahead of its tests and each test as
# soon as its build is done, on VLT_CORES cores. A test takes one and a build
# VLT_BUILD_SLOTS, fewer than its VLT_JOBS compile jobs, because it spends
# minutes in Verilator on one thread first. Under a make job server (CI) a
# build takes one token like a test, and its compile jobs take more tokens
# from the same server.
define vlt_list
$(shell mkdir -p $(1))
$(file > $(1)/tests.list,# generated by the Makefile)
$(foreach test,$(4),$(file >> $(1)/tests.list,$(test)$(TAB)$(call vlt_bench_of,$(test))$(TAB)$(call vlt_run_$(test),$(2),$(2)/cases,$(call $(3),$(test)))))
$(file > $(1)/builds.list,# generated by the Makefile)
$(foreach bench,$(VLT_BENCHES),$(file >> $(1)/builds.list,$(bench)$(TAB)$(VLT_BUILD_SLOTS)$(TAB)1$(TAB)$(MAKE) --no-print-directory $(2)/$(bench)/$(VLT_TOP_$(bench))))
endef

.PHONY: test-verilator vlt-build coverage coverage-build
vlt-build: $(foreach bench,$(VLT_BENCHES),$(VLT_DIR)/$(bench)/$(VLT_TOP_$(bench)))

test-verilator:
	$(call vlt_list,$(VLT_DIR),$(VLT_DIR),,$(VLT_TESTS))
	$(PYTHON) dv/run_suite.py --list $(VLT_DIR)/tests.list --builds $(VLT_DIR)/builds.list \
	  --known dv/known_failures.txt --jobs $(VLT_CORES) --logs $(VLT_DIR)/logs $(if $(ONLY),--only '$(ONLY)')

# coverage: the tests of make test less COV_LEAVE_OUT, then the merged figures against the targets
# Leave out tests that add no line, branch arm or bin to what the others hit
# (see Code coverage in doc/verification.rst). make test still runs them, and
# the benches left without a test here (unit_qr, unit_qr_exact and the reduced
# top) are not built for coverage.
COV_LEAVE_OUT := top_prior_wait top_qr_time_8rx top_mmse_qr_time top_qr_time top_full_rate_8x4 \
  top_mmse_full_rate_8x4 top_full_rate_4096 top_full_rate_qam4096 top_stall_tolerance \
  top_random_s1 top_random_s2 top_random_s3 unit_qr unit_qr_exact $(VLT_REDUCED)
# The product bench's build is the longest job left, so its tests go first.
COV_TESTS := $(filter-out $(COV_LEAVE_OUT),$(filter top_%,$(VLT_TESTS)) $(filter unit_%,$(VLT_TESTS)))
cov_file = +verilator+coverage+file+$(COV_DIR)/data/$(1).dat
coverage-build: $(foreach bench,$(VLT_BENCHES),$(COV_DIR)/$(bench)/$(VLT_TOP_$(bench)))

coverage:
	$(call vlt_list,$(COV_DIR),$(COV_DIR),cov_file,$(COV_TESTS))
	rm -rf $(COV_DIR)/data $(COV_DIR)/logs && mkdir -p $(COV_DIR)/data
	suite=0; $(PYTHON) dv/run_suite.py --list $(COV_DIR)/tests.list --builds $(COV_DIR)/builds.list \
	  --known dv/known_failures.txt --jobs $(VLT_CORES) --logs $(COV_DIR)/logs || suite=$$?; \
	$(PYTHON) dv/coverage/coverage.py --tests $(COV_DIR)/tests.list --data $(COV_DIR)/data \
	  --logs $(COV_DIR)/logs --exclusions dv/coverage/exclusions.txt --out $(COV_DIR)/report \
	  --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) && exit $$suite

# mutation check: the faults of dv/mutants/mutants.tsv for the units in dv/mutants/ci_units.txt
.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py

# equivalence proofs of the survivors in dv/mutants/proved.txt, which run.py counts
.PHONY: mutants-prove
mutants-prove:
	$(PYTHON) dv/mutants/prove.py

# proofs: the LLR output at skid depths 4 and 2, the reduced top with its
# datapath cut, the descriptor queue alone at both sizes, and the QR with the
# banks it fills; every task must pass
# Every task is a run of its own on one core, taken from the job server under
# CI, so that its timeout counts from its own start and it has a core to
# itself for the whole of it. A timeout shared by the tasks of a file, or a
# task sharing its core, would let the solver spend less CPU than the timeout
# allows. The longest tasks start first.
FORMAL_DIR   := $(BUILD)/formal
FORMAL_TASKS := bb_mimo:vector bb_queue:skips bb_qr_bank:qr_prove bb_output:progress4 \
  bb_qr_bank:qr_count bb_output:order4 bb_output:latency2 bb_queue:room bb_queue:prove \
  bb_queue:release bb_output:progress2 bb_output:order2 bb_output:latency4 bb_mimo:queue_prove \
  bb_mimo:bank_prove bb_output:hold4 bb_output:hold2 bb_qr_bank:fill_prove \
  bb_queue:release_reduced bb_queue:room_reduced bb_queue:overdue bb_queue:overdue_reduced
# The CORDIC stages of the rotation cell and the vectoring unit against the
# reference iterations take about 6 minutes of CPU, so they run outside CI,
# in formal-cordic. The units' own assertions check the same in every
# simulation.
CORDIC_DIR   := $(BUILD)/formal_cordic
CORDIC_TASKS := bb_cordic:stage2 bb_cordic_vec:stage2 bb_cordic_vec:stage3 bb_cordic_vec:stage1 \
  bb_cordic:stage3 bb_cordic:stage4 bb_cordic:stage5 bb_cordic:stage6 bb_cordic:stage7 \
  bb_cordic:stage8 bb_cordic:stage1 bb_cordic:stage0 bb_cordic_vec:stage4 bb_cordic_vec:stage5 \
  bb_cordic_vec:stage6 bb_cordic_vec:stage7 bb_cordic_vec:stage0 bb_cordic:stage9 \
  bb_cordic_vec:stage8
# word bounds of the CORDIC chain, one task per stage or link
CORDIC_TASKS += bb_cordic_range:gain bb_cordic_range:rot0 bb_cordic_range:rot1 \
  bb_cordic_range:rot2 bb_cordic_range:rot3 bb_cordic_range:rot4 bb_cordic_range:rot5 \
  bb_cordic_range:rot6 bb_cordic_range:rot7 bb_cordic_range:rot8 bb_cordic_range:vec0 \
  bb_cordic_range:vec1 bb_cordic_range:vec2 bb_cordic_range:vec3 bb_cordic_range:vec4 \
  bb_cordic_range:vec5 bb_cordic_range:vec6 bb_cordic_range:vec7 bb_cordic_range:sort \
  bb_cordic_range:rot9 bb_cordic_range:vec8
# The vector path of the reduced top to depth 141, which a packet whose
# descriptor is pushed over APB needs, takes about 9 minutes of one core, so
# it runs outside CI, in formal-vector. CI proves the same path to depth 124.
VECTOR_DIR   := $(BUILD)/formal_vector
VECTOR_TASKS := bb_mimo:vector_apb
# peak memory in GB, the vector task's measured and taken for every task of the file
FORMAL_PEAK_bb_mimo := 1.0
formal_file = $(word 1,$(subst :, ,$(1)))
formal_task = $(word 2,$(subst :, ,$(1)))

# list of proof tasks, one run each: $(call formal_list,tasks,folder)
# Every task gets a folder of its own, because the tasks of one file would
# otherwise share a status database, which a task that starts later with -f
# clears under one that is still running.
define formal_list
$(shell mkdir -p $(2))
$(file > $(2)/tasks.list,# generated by the Makefile)
$(foreach task,$(1),$(file >> $(2)/tasks.list,$(call formal_file,$(task))_$(call formal_task,$(task))$(TAB)MAKEFLAGS= $(call memory,$(FORMAL_PEAK_$(call formal_file,$(task)))) sby -f -j 1 --prefix $(2)/$(call formal_file,$(task))_$(call formal_task,$(task))/$(call formal_file,$(task)) dv/formal/$(call formal_file,$(task)).sby $(call formal_task,$(task))))
endef

.PHONY: formal formal-cordic formal-vector formal-output formal-top formal-queue formal-qr-bank
formal:
	@for file in dv/formal/*.sby; do name=$$(basename $$file .sby); \
	  for task in $$(sed -n '/^\[tasks\]/,/^\[/s/^\([a-z][a-z_0-9]*\).*/\1/p' $$file); do \
	    case " $(FORMAL_TASKS) $(CORDIC_TASKS) $(VECTOR_TASKS) " in *" $$name:$$task "*) ;; \
	      *) echo "formal: task $$task of $$file is in none of FORMAL_TASKS, CORDIC_TASKS and VECTOR_TASKS"; exit 1 ;; esac; \
	  done; done
	$(call formal_list,$(FORMAL_TASKS),$(FORMAL_DIR))
	$(PYTHON) dv/run_suite.py --list $(FORMAL_DIR)/tasks.list --logs $(FORMAL_DIR)/logs --jobs $(CORES)

formal-cordic:
	$(call formal_list,$(CORDIC_TASKS),$(CORDIC_DIR))
	$(PYTHON) dv/run_suite.py --list $(CORDIC_DIR)/tasks.list --logs $(CORDIC_DIR)/logs --jobs $(CORES)

formal-vector:
	$(call formal_list,$(VECTOR_TASKS),$(VECTOR_DIR))
	$(PYTHON) dv/run_suite.py --list $(VECTOR_DIR)/tasks.list --logs $(VECTOR_DIR)/logs --jobs $(CORES)

formal-output:
	mkdir -p $(BUILD)/formal
	MAKEFLAGS= sby -f -j $(CORES) --prefix $(BUILD)/formal/bb_output dv/formal/bb_output.sby

formal-top:
	mkdir -p $(BUILD)/formal
	MAKEFLAGS= sby -f -j 3 --prefix $(BUILD)/formal/bb_mimo dv/formal/bb_mimo.sby

# the queue's tasks of FORMAL_TASKS, each a run of its own as in formal
QUEUE_DIR := $(BUILD)/formal_queue
formal-queue:
	$(call formal_list,$(filter bb_queue:%,$(FORMAL_TASKS)),$(QUEUE_DIR))
	$(PYTHON) dv/run_suite.py --list $(QUEUE_DIR)/tasks.list --logs $(QUEUE_DIR)/logs --jobs $(CORES)

formal-qr-bank:
	mkdir -p $(BUILD)/formal
	MAKEFLAGS= sby -f -j 2 --prefix $(BUILD)/formal/bb_qr_bank dv/formal/bb_qr_bank.sby

# ---------------------------------------------------------------------------
# elab: synthesis reads the whole design in both builds, no latch, loop or
# driver fault, and no warning that tools/ does not accept with its reason
elab: tools-check
	$(JOB_TOKEN) $(elab_check) $(call elab_cmd,$(TOP),$(MACROS),$(RTL_F))
	$(JOB_TOKEN) $(elab_check) $(call elab_cmd,$(REDUCED),$(MACROS),$(RTL_F))

# ---------------------------------------------------------------------------
# synthesis at 480 MHz, ASAP7 slow corner (outside CI)
# The whole design is about ten million cells, so every distinct unit is
# synthesized alone and the top is synthesized with the K-best levels as
# black boxes. One level stands for all sixteen (synth-level).
# The top's constraints time its rst_n port into the reset synchronizer. A
# unit alone gets the synchronized reset, timed as any other input.
TOP_SDC      := syn/bb_mimo_top.sdc
UNIT_SDC     := syn/bb_unit.sdc
SYNTH_DIR    := $(BUILD)/synth
SYNTH_UNITS  := bb_qr bb_rotation bb_chan_mem bb_output bb_ingest bb_desc_queue bb_regs \
                bb_timebase bb_survivor_mem bb_llr_unit
SYNTH_BOXES  := bb_kbest_level
PORT_PATHS   := $(SYNTH_DIR)/$(TOP)/$(TOP).port_paths

.PHONY: synth-units synth-boxes synth-top synth-ports synth-table synth-reset
# one synthesis at a time, also under make -j
synth:
	$(MAKE) synth-units
	$(MAKE) synth-top
	$(MAKE) synth-table
	$(MAKE) synth-ports

synth-units:
	for unit in $(SYNTH_UNITS); do \
	  $(call synth_cmd,$$unit,$(RTL_F),$(UNIT_SDC),$(SYNTH_DIR)/$$unit) || exit 1; \
	done

# Every black box gets a Liberty model from syn/NAME.pins: its register pins
# time from the register cell below, the others keep the port delays of the
# SDC, and paths between two such pins of two boxes are cut (syn/box_model.py).
BOX_DIR      := $(SYNTH_DIR)/boxes
BOX_REGISTER := DFFHQx4_ASAP7_75t_R
BOX_SEQ_LIB   = $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

synth-boxes:
	mkdir -p $(BOX_DIR)
	for box in $(SYNTH_BOXES); do \
	  $(call ports_cmd,$$box,$(RTL_F),$(BOX_DIR)/$$box.ports.json) && \
	  $(PYTHON) syn/box_model.py --cell $$box --ports $(BOX_DIR)/$$box.ports.json \
	    --pins syn/$$box.pins --sdc $(UNIT_SDC) --register-lib $(BOX_SEQ_LIB) --register $(BOX_REGISTER) \
	    -o $(BOX_DIR)/$$box.lib --exceptions $(BOX_DIR)/$$box.sdc || exit 1; \
	done

# SYNTH_KEEP builds the modules named once for all their places, to save memory
SYNTH_KEEP ?=
synth-top: synth-boxes
	BOX_MODELS="$(SYNTH_BOXES:%=$(BOX_DIR)/%.lib)" BOX_SDC="$(SYNTH_BOXES:%=$(BOX_DIR)/%.sdc)" \
	  KEEP_MODULES="$(SYNTH_KEEP)" \
	  $(call synth_cmd,$(TOP),$(RTL_F),$(TOP_SDC),$(SYNTH_DIR)/$(TOP),$(SYNTH_BOXES))

# The row and r that a level hands to the next, reported from the inputs and
# to the outputs of the level (context bits 766:764 and 656:636).
LEVEL_CHAIN_BITS := 766 765 764 $(shell seq 656 -1 636)

synth-level:
	PATHS_FROM="$(LEVEL_CHAIN_BITS:%=in_ctx[%])" PATHS_TO="$(LEVEL_CHAIN_BITS:%=out_ctx[%])" \
	  $(call synth_cmd,bb_kbest_level,rtl/bb_kbest_level.f,$(UNIT_SDC),$(BUILD)/synth_level)

# One module alone, with its layout wrapper from pnr/units.txt if it has one.
# UNIT_BOXES keeps some of SYNTH_BOXES as black boxes with their models, as
# in synth-top (make synth-unit-bb_lane UNIT_BOXES=bb_kbest_level).
UNIT_BOXES ?=
synth-unit-%: $(if $(UNIT_BOXES),synth-boxes)
	mkdir -p $(SYNTH_DIR)/$*
	cat $(RTL_F) > $(SYNTH_DIR)/$*/files.f
	for file in $(call pnr_extra,$*); do echo $$file >> $(SYNTH_DIR)/$*/files.f; done
	$(if $(filter-out $(SYNTH_BOXES),$(UNIT_BOXES)),@echo "synth-unit: $(filter-out $(SYNTH_BOXES),$(UNIT_BOXES)) not in SYNTH_BOXES"; exit 1)
	$(if $(UNIT_BOXES),BOX_MODELS="$(UNIT_BOXES:%=$(BOX_DIR)/%.lib)" BOX_SDC="$(UNIT_BOXES:%=$(BOX_DIR)/%.sdc)") \
	  $(call synth_cmd,$(or $(call pnr_field,$*,2),$*),$(SYNTH_DIR)/$*/files.f,$(UNIT_SDC),$(SYNTH_DIR)/$*,$(UNIT_BOXES))

# figures of every summary found, the level's included if it was run
synth-table:
	@printf '%-18s %10s %10s %12s %10s %10s\n' unit cells registers 'area um2' 'slack ps' 'port paths'
	@cat $(SYNTH_DIR)/*/*.summary $(wildcard $(BUILD)/synth_level/*.summary) | awk \
	  '$$1 == "unit" { unit = $$2 } $$1 == "cells" { cells = $$2 } \
	   $$1 == "registers" { regs = $$2 } $$1 == "area" { area = $$2 } \
	   $$1 == "slack" { slack = $$2 } \
	   $$1 == "port_paths" { printf "%-18s %10s %10s %12s %10s %10s\n", unit, cells, regs, area, slack, $$2 }'

# no combinational path may run from an input port to an output port of the top
synth-ports:
	@test -f $(PORT_PATHS) || { echo "synth-ports: $(PORT_PATHS) is missing"; exit 1; }
	@count=$$(sed -n 's/^paths \([0-9]*\)$$/\1/p' $(PORT_PATHS)); \
	test -n "$$count" || { echo "synth-ports: $(PORT_PATHS) has no count"; exit 1; }; \
	test "$$(grep -vc '^paths ' $(PORT_PATHS))" = "$$count" \
	  || { echo "synth-ports: $(PORT_PATHS) does not match its count"; exit 1; }; \
	if [ "$$count" != 0 ]; then \
	  grep -v '^paths ' $(PORT_PATHS) | sed 's/^\([^ ]*\) \([^ ]*\)$$/  \1 -> \2/'; \
	  echo "synth-ports: $$count input-to-output paths"; exit 1; \
	fi; \
	echo "synth-ports: no path from an input port to an output port"

# Assertion of rst_n lowers these outputs within the cycle, through the reset
# synchronizer's clear. The top is synthesized with its large units as black
# boxes, which hold none of these paths, and every output must have a timed
# path from rst_n that meets the clock.
RESET_BOXES   := bb_kbest_level bb_qr_op bb_qr_scale bb_rotation_stream bb_survivor_mem
RESET_OUTPUTS := s_axis_chan_tready s_axis_rx_tready s_axis_prior_tready pready m_axis_llr_tvalid irq
synth-reset:
	PATHS_FROM=rst_n PATHS_EACH="$(RESET_OUTPUTS)" \
	  $(call synth_cmd,$(TOP),$(RTL_F),$(TOP_SDC),$(BUILD)/synth_reset,$(RESET_BOXES))
	@awk '$$1 == "slack_to" { ends++ } $$1 == "slack_to" && $$3 < 0 { print "synth-reset: " $$2 " misses by " -$$3 " ps"; late = 1 } \
	  END { if (ends != $(words $(RESET_OUTPUTS))) print "synth-reset: " ends + 0 " of $(words $(RESET_OUTPUTS)) outputs timed"; \
	        exit late || ends != $(words $(RESET_OUTPUTS)) }' $(BUILD)/synth_reset/$(TOP).summary
	@echo "synth-reset: rst_n reaches every output that reset lowers within the cycle"

# ingest with its slices and queue, and the register block, each on its own
synth-ingest:
	$(call synth_cmd,bb_ingest,rtl/bb_ingest.f,$(UNIT_SDC),$(BUILD)/synth_ingest)

synth-regs:
	$(call synth_cmd,bb_regs,rtl/bb_regs.f,$(UNIT_SDC),$(BUILD)/synth_regs)

# ---------------------------------------------------------------------------
# gls: the synthesized netlist in the simulator from X, with the kit's cell
# models (outside CI). The full design is about ten million cells, so the
# reduced build stands in for it. The qpsk and reset benches also run on the
# RTL, to tell a synthesis fault from a design one.
GLS_TOP      ?= $(REDUCED)
GLS_BENCH    := $(if $(filter $(REDUCED),$(GLS_TOP)),bb_tb_reduced,bb_tb)
GLS_NSC      ?= 16
GLS_DIR      := $(BUILD)/gls
GLS_NETLIST  := $(GLS_DIR)/synth/$(GLS_TOP).v
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    := $(wildcard $(GLS_CELL_DIR)/*_RVT_*.v) $(GLS_CELL_DIR)/empty.v
GLS_PACKAGES := rtl/bb_pkg.sv rtl/bb_qr_pkg.sv rtl/bb_kbest_pkg.sv
GLS_QPSK     := +TEST=qpsk_4x2 +NSC=$(GLS_NSC)

gls_cmd = $(call gls_sim_cmd,$(1),$(GLS_PACKAGES) $(GLS_NETLIST) $(2),$(3),$(SEED),$(4),$(GLS_CELLS) $(MACROS),BB_NETLIST=$(GLS_TOP))

GLS_TESTS := gls_qpsk_4x2 gls_reset_x gls_rtl_qpsk_4x2 gls_rtl_reset_x $(if $(filter $(REDUCED),$(GLS_TOP)),gls_reduced)
TEST_CMD_gls_qpsk_4x2     = $(call gls_cmd,dv/tb/bb_tb.f,$(MODEL),$(GLS_BENCH),$(GLS_QPSK))
TEST_CMD_gls_reduced      = $(call gls_cmd,dv/tb/bb_tb.f,$(MODEL),$(GLS_BENCH),+TEST=reduced)
TEST_CMD_gls_reset_x      = $(call gls_cmd,,dv/gls/bb_gls_reset_tb.sv,bb_gls_reset_tb,)
TEST_CMD_gls_rtl_qpsk_4x2 = $(call sim_cmd,$(RTL_F) $(MACRO_F) dv/tb/bb_tb.f,$(MODEL),$(GLS_BENCH),$(SEED),$(GLS_QPSK))
TEST_CMD_gls_rtl_reset_x  = $(call sim_cmd,$(RTL_F) $(MACRO_F),dv/gls/bb_gls_reset_tb.sv,bb_gls_reset_tb,$(SEED),$(call sim_define,BB_NETLIST=$(GLS_TOP)))

.PHONY: gls gls-cells
gls: tools-check gls-cells $(GLS_NETLIST) $(GLS_DIR)/tests.list
	$(PYTHON) dv/run_suite.py --list $(GLS_DIR)/tests.list --known dv/known_failures.txt --jobs 2 \
	  --logs $(GLS_DIR)/test $(if $(ONLY),--only '$(ONLY)')

gls-cells:
	@test -n "$(FLOW_HOME)" && test -f $(GLS_CELL_DIR)/empty.v && test -n "$(filter-out $(GLS_CELL_DIR)/empty.v,$(GLS_CELLS))" \
	  || { echo "gls: no cell models in '$(GLS_CELL_DIR)', FLOW_HOME must name the flow scripts"; exit 1; }

# one synthesis at the slow corner, redone when the RTL or the constraints change
$(GLS_NETLIST): $(shell cat $(RTL_F)) $(TOP_SDC)
	$(call synth_cmd,$(GLS_TOP),$(RTL_F),$(TOP_SDC),$(GLS_DIR)/synth) || { rm -f $@; exit 1; }

$(GLS_DIR)/tests.list: FORCE
	$(shell mkdir -p $(GLS_DIR))
	$(file > $@,# generated by the Makefile)
	$(foreach name,$(GLS_TESTS),$(file >> $@,$(name)$(TAB)$(TEST_CMD_$(name))))

# layout at 480 MHz, corners WC and BC, unit by unit (outside CI)
# Units past 40,000 cells run at the reduced size, see pnr/units.txt. A failed
# unit leaves its reports missing, so the check fails on it.
PNR_DIR    := $(BUILD)/pnr
PNR_UNITS  := $(shell sed -n 's/^\([a-z_0-9]\+\).*/\1/p' pnr/units.txt)
pnr_field   = $(word $(2),$(shell grep '^$(1) ' pnr/units.txt))
pnr_extra   = $(filter-out -,$(call pnr_field,$(1),4))

# The flow writes a database at every stage, which fills the disk over a
# full run. Once a unit's reports are checked, pnr/prune.py removes all but
# its logs, reports, routed netlist and synthesis stages. A unit that fails
# keeps everything for debugging. PNR_KEEP=1 keeps every file of every unit,
# and PNR_KEEP_FAILED=0 prunes a failed unit as well.
PNR_KEEP        ?= 0
PNR_KEEP_FAILED ?= 1
pnr_prune = $(PYTHON) pnr/prune.py $(1) --keep $(call pnr_netlist,$(1),$(2)) --keep $(call pnr_stages,$(1))

.PHONY: pnr pnr-check equivalence
pnr:
	status=0; \
	for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	$(MAKE) --no-print-directory pnr-check || status=1; \
	exit $$status

pnr-%:
	status=0; \
	PNR_RESET_OUTPUTS="$(RESET_OUTPUTS)" CORE_UTILIZATION=$(call pnr_field,$*,3) NUM_CORES=$(or $(NUM_CORES),4) \
	  $(call pnr_cmd,$*,$(call pnr_field,$*,2),$(PNR_DIR)/$*,pnr/config.mk,$(UNIT_SDC),$(call pnr_extra,$*)) || status=1; \
	$(PYTHON) pnr/check_reports.py --build $(PNR_DIR) $* || status=1; \
	if [ "$(PNR_KEEP)" != 1 ] && { [ $$status = 0 ] || [ "$(PNR_KEEP_FAILED)" != 1 ]; }; then \
	  $(call pnr_prune,$(PNR_DIR)/$*,$(call pnr_field,$*,2)) || status=1; \
	fi; \
	exit $$status

pnr-check:
	$(PYTHON) pnr/check_reports.py --build $(PNR_DIR) $(PNR_UNITS)

# every routed netlist against its RTL, macros compared at their pins
equivalence:
	status=0; \
	for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory equivalence-$$unit || status=1; done; \
	$(PYTHON) pnr/check_reports.py --build $(PNR_DIR) --equivalence $(PNR_UNITS) || status=1; \
	exit $$status

# The proof's copies of the netlists and stages are removed when it passes,
# unless PNR_KEEP=1.
equivalence-%:
	$(call equivalence_cmd,$(call pnr_field,$*,2),$(PNR_DIR)/$*/equivalence,\
	  $(call pnr_netlist,$(PNR_DIR)/$*,$(call pnr_field,$*,2)),$(call pnr_stages,$(PNR_DIR)/$*),$(call pnr_extra,$*)) \
	  $(if $(filter 1,$(PNR_KEEP)),,&& rm -rf $(PNR_DIR)/$*/equivalence/in)

# ---------------------------------------------------------------------------
# accuracy: RTL bit error rate against the float K-best (outside CI)
# ACCURACY_ARGS picks points and counts, e.g. '--points 1:25.0 1:15.5:8 --vectors 200000 --workers 5'
ACCURACY_ARGS ?=
.PHONY: accuracy accuracy-run
accuracy: $(MODEL_LIB)
	$(PYTHON) dv/py/bb_accuracy_rtl.py --build $(BUILD)/accuracy --seed $(SEED) $(ACCURACY_ARGS)

# one simulator run of the accuracy test on a stimulus file
accuracy-run: $(MODEL_LIB)
	$(call top_cmd,accuracy) +STIM=$(STIM) +HARD=$(HARD)

# the float K-best alone at SNRS for modulation code MOD and NRX receive antennas,
# to place the accuracy points
MOD ?= 1
NRX ?= 4
MMSE ?= 0
WORKERS ?= 4
.PHONY: accuracy-sweep
accuracy-sweep:
	$(PYTHON) dv/py/bb_accuracy_rtl.py --build $(BUILD)/accuracy --mod $(MOD) --nrx $(NRX) \
	  $(if $(filter 1,$(MMSE)),--mmse) --workers $(WORKERS) --sweep $(SNRS)

# fixed-point study: word sizes and rounding losses at 4096-QAM, 4 and 8 antennas, zero-forcing
# and MMSE (outside CI).
# Its bit-exact QR is first held against the C++ model.
.PHONY: fixed-point
fixed-point: $(MODEL_LIB)
	$(PYTHON) dv/py/bb_qr_fixed.py
	$(PYTHON) dv/py/bb_fixed_point.py

clean:
	rm -rf $(BUILD)

.PHONY: FORCE
FORCE:

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

ROOT := $(abspath $(CURDIR)/..)
BUILD_DIR ?= $(ROOT)/build/dv
TEST_LIST := $(CURDIR)/tests/tests.list
JOBS ?= $(shell nproc)

-include $(ROOT)/tools/tools.mk
include $(CURDIR)/sizes.mk

# T=<test>@<size> names the size along with the test
ifneq ($(findstring @,$(T)),)
override SIZE := $(lastword $(subst @, ,$(T)))
override T := $(firstword $(subst @, ,$(T)))
endif
SIZE ?= full
# a netlist has the parameters of its synthesis, which is full size
ifeq ($(GATE),1)
override SIZE := full
endif
ifeq ($(filter $(SIZE),$(SIZES)),)
$(error SIZE is $(SIZE), not one of $(SIZES))
endif
SIZE_PARAMS := $(SIZE_$(SIZE))
SIZE_DIR := $(BUILD_DIR)/$(SIZE)

# The harness is built by the team simulator's Verilator front end. SIM=verilator
# builds the same harness with Verilator, which also makes every coverage build,
# because the team simulator counts no line or branch coverage.
SIM ?= team
ifeq ($(COVERAGE),1)
override SIM := verilator
endif
ifeq ($(GATE),1)
override SIM := team
override COVERAGE :=
endif
VERILATOR ?= verilator
ifeq ($(SIM),team)
VERILATE = $(SIM_VERILATE_REPORTED)
FORM_CHECK = $(SIM_FORM)
OBJ_DIR := $(SIZE_DIR)/team$(if $(filter 1,$(GATE)),-gate)
else
VERILATE = $(VERILATOR)
OBJ_DIR := $(SIZE_DIR)/verilator
endif

# COVERAGE=1 keeps a separate line and branch coverage build. Each of its runs
# works in a folder of its own, where the harness leaves its data file.
ifeq ($(COVERAGE),1)
OBJ_DIR := $(OBJ_DIR)-coverage
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_RUNS ?= $(SIZE_DIR)/coverage
RUN_DIR = $(COVERAGE_RUNS)/$(T)
else
COVERAGE_FLAGS :=
RUN_DIR = $(OBJ_DIR)
endif
HARNESS := $(OBJ_DIR)/harness

RTL_F := $(ROOT)/rtl/bc_top.f
MACRO_F := $(ROOT)/dv/macros/macros.f
RTL_SOURCES := $(addprefix $(ROOT)/,$(strip $(file < $(RTL_F))) $(strip $(file < $(MACRO_F))))
DESIGN_ARGS := -f $(MACRO_F) -f $(RTL_F) $(addprefix -G,$(SIZE_PARAMS))
TB_SOURCES := $(filter-out %_test.cpp,$(wildcard $(CURDIR)/tb/*.cpp $(CURDIR)/model/*.cpp \
	$(CURDIR)/tests/*.cpp))
TB_HEADERS := $(wildcard $(CURDIR)/tb/*.h $(CURDIR)/model/*.h $(CURDIR)/tests/*.h) \
	$(ROOT)/sw/include/bc_regs.h
# checkers bound into the design, one file each
BIND_SOURCES := $(sort $(wildcard $(CURDIR)/bind/*.sv))
CXXFLAGS := -std=c++17 -I$(ROOT)/sw/include -I$(CURDIR)/tb -I$(CURDIR)/model -I$(CURDIR)/tests \
	$(addprefix -DBC_,$(SIZE_PARAMS))

# GATE=1 builds the same harness around a synthesized netlist of the full-size
# design, with the ASAP7 cell models and the macro models. The platform's plain
# flip-flop models stand in for the kit's UDP tables, and the clock gate and
# the edge capture cell come from the macro models. Checkers bound into the
# RTL have nothing to bind to in a netlist.
NETLIST ?= $(ROOT)/build/synth/bc_top.v
CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS := $(addprefix $(CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
	asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_SIMPLE_RVT_TT_201020.v dff.v empty.v)
ifeq ($(GATE),1)
RTL_SOURCES := $(abspath $(NETLIST)) $(CELL_MODELS) $(addprefix $(ROOT)/,$(strip $(file < $(MACRO_F))))
DESIGN_ARGS := $(RTL_SOURCES)
BIND_SOURCES :=
RTL_F :=
endif

# The C++ compiler takes most of the build time. The generated model and the
# harness are compiled at -O1 and the run-once code at -O0, which roughly
# halves the build and costs little run time. CXXFLAGS must carry no -O,
# because it comes after these on the compiler's command line.
CXX_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
OUTPUT_SPLIT ?= 10000

VERILATE_FLAGS := --cc --exe --build -O2 --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module bc_top -j $(JOBS) \
	--output-split $(OUTPUT_SPLIT) --output-split-cfuncs $(OUTPUT_SPLIT) \
	-CFLAGS "$(CXXFLAGS)" -MAKEFLAGS "$(CXX_OPT)" --Mdir $(OBJ_DIR) -o harness
VERILATE_EXTRA ?=

# The testbench is compiled apart from the design and before the simulator
# starts, so that its compiler jobs do not run beside the simulator's build
# step, whose limit of CPU time they would bring closer. Only the harness's
# main file includes the generated model and is compiled in that step.
HARNESS_MAIN := $(CURDIR)/tb/main.cpp
BENCH_SOURCES := $(filter-out $(HARNESS_MAIN),$(TB_SOURCES))
BENCH_DIR := $(OBJ_DIR)/bench
BENCH_OBJECTS := $(patsubst %.cpp,$(BENCH_DIR)/%.o,$(notdir $(BENCH_SOURCES)))
BENCH_OPT ?= -O1
vpath %.cpp $(CURDIR)/tb $(CURDIR)/model $(CURDIR)/tests

# the objects build side by side unless a parent make shares its jobs
ifeq ($(findstring jobserver,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

# stale builds
# An object or harness takes the time at which its build started, not the
# time it was written. A source edited while the build runs is then newer
# than the result, so the next make builds it again. The harness is removed
# first, because Verilator's own make does not relink it for a changed
# testbench object.
$(BENCH_DIR)/%.o: %.cpp
	@mkdir -p $(BENCH_DIR)
	@touch $@.start
	$(OBJCACHE) $(CXX) $(CXXFLAGS) $(BENCH_OPT) -MMD -MP -c -o $@ $<
	@touch -r $@.start $@ && rm -f $@.start

-include $(wildcard $(BENCH_DIR)/*.d)

.PHONY: build form list list-harness list-sizes run test clean model-test FORCE

build: $(HARNESS)

MODEL_TEST := $(SIZE_DIR)/model/bc_model_test
MODEL_TEST_SOURCES := $(CURDIR)/model/bc_model_test.cpp $(CURDIR)/model/bc_model.cpp \
	$(CURDIR)/model/bc_rate_model.cpp \
	$(CURDIR)/tb/scoreboard.cpp

model-test: $(MODEL_TEST)

$(MODEL_TEST): $(MODEL_TEST_SOURCES) $(TB_HEADERS)
	@mkdir -p $(dir $@)
	$(CXX) $(CXXFLAGS) -O1 -o $@ $(MODEL_TEST_SOURCES)

# A source file added or removed changes no timestamp, so the list itself is
# kept as a file that is rewritten only when it differs.
SOURCE_LIST := $(OBJ_DIR)/sources.txt

$(SOURCE_LIST): FORCE
	@mkdir -p $(OBJ_DIR)
	@echo '$(RTL_SOURCES) $(BIND_SOURCES) $(TB_SOURCES)' | cmp -s - $@ || \
	  echo '$(RTL_SOURCES) $(BIND_SOURCES) $(TB_SOURCES)' > $@

FORCE:

$(HARNESS): $(RTL_SOURCES) $(BIND_SOURCES) $(HARNESS_MAIN) $(BENCH_OBJECTS) $(TB_HEADERS) \
	$(RTL_F) $(MACRO_F) $(SOURCE_LIST)
	@mkdir -p $(OBJ_DIR)
	@touch $(OBJ_DIR)/build.start
	rm -f $@
	cd $(ROOT) && $(VERILATE) $(VERILATE_FLAGS) $(COVERAGE_FLAGS) $(VERILATE_EXTRA) $(DESIGN_ARGS) $(BIND_SOURCES) \
		$(HARNESS_MAIN) $(BENCH_OBJECTS) \
		> $(OBJ_DIR)/build.log 2>&1 || { tail -40 $(OBJ_DIR)/build.log; exit 1; }
	@touch -r $(OBJ_DIR)/build.start $@
	$(if $(FORM_CHECK),$(FORM_CHECK) $(OBJ_DIR)/build.log)

# Every run of the list, one line each. A run at full size has the test's own
# name and one at another size adds @<size>, as in random_1@mid.
# the form in which the simulator built the harness
form:
ifeq ($(SIM),team)
	@$(FORM_CHECK) --name $(OBJ_DIR)/build.log
else
	@echo Verilator
endif

list:
	@awk '!/^#/ && NF { n = split($$4, sizes, ","); \
	  for (i = 1; i <= n; ++i) print $$1 (sizes[i] == "full" ? "" : "@" sizes[i]) }' $(TEST_LIST)

# tests that run the top-level harness at full size
list-harness:
	@awk '!/^#/ && NF && $$2 != "-" && index("," $$4 ",", ",full,") { print $$1 }' $(TEST_LIST)

# the sizes that some test of the list runs at
list-sizes:
	@awk '!/^#/ && NF { n = split($$4, sizes, ","); for (i = 1; i <= n; ++i) print sizes[i] }' \
	  $(TEST_LIST) | sort -u

ifeq ($(T),unit_bank)
run:
	$(MAKE) -C unit/bank run
else ifeq ($(T),model_selftest)
run: $(MODEL_TEST)
	$(MODEL_TEST)
else
run: $(HARNESS)
	@[ -n "$(T)" ] || { echo "usage: make run T=<test>"; exit 2; }
	@set -- $$(awk -v name='$(T)' '$$1 == name { $$1 = ""; print; exit }' $(TEST_LIST)); \
	[ $$# -ge 3 ] || { echo "unknown test $(T)"; exit 2; }; \
	test=$$1; seed=$$2; sizes=$$3; shift 3; \
	[[ ",$$sizes," == *",$(SIZE),"* ]] || { echo "$(T) is not listed for size $(SIZE)"; exit 2; }; \
	rm -f $(RUN_DIR)/coverage_*.dat; mkdir -p $(RUN_DIR); \
	cd $(RUN_DIR) && $(abspath $(HARNESS)) +test=$$test +seed=$$seed +verilator+seed+$$seed "$$@"
endif

test:
	@mkdir -p $(BUILD_DIR)/logs; passed=0; failed=0; \
	for name in $$($(MAKE) -s --no-print-directory list); do \
	  if $(MAKE) -s --no-print-directory run T=$$name > $(BUILD_DIR)/logs/$$name.log 2>&1; then \
	    passed=$$((passed + 1)); echo "PASS $$name"; \
	  else failed=$$((failed + 1)); echo "FAIL $$name"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD_DIR)

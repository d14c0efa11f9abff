SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

TOP ?= bc_top
RESET ?= i_rst_n
RTL_F ?= rtl/bc_top.f
MACRO_F := dv/macros/macros.f
WAIVERS := rtl/lint_waivers.vlt
BUILD ?= build
DV ?= dv
include $(DV)/sizes.mk

PARAMS ?=
SDC ?= syn/constraints.sdc
PROOF_PARAMS := NUM_CORES=1 FILES_PER_CORE=2 NUM_IDS=64 NUM_BANKS=2 NUM_WIRED=2 \
	NUM_CORE_SETS=1

MACRO_MODELS := $(strip $(file < $(MACRO_F)))
MACRO_CELLS := $(filter-out bc_%,$(basename $(notdir $(MACRO_MODELS))))

include tools/tools.mk

# slow corner of the ASAP7 platform
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
LEF_DIR := $(PLATFORM_DIR)/lef
RAM_CELLS := $(filter fakeram%,$(MACRO_CELLS))
SLOW_LIBS := \
	$(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
RAM_LIBS := $(foreach cell,$(RAM_CELLS),$(LIB_DIR)/$(cell).lib)
LEFS := \
	$(LEF_DIR)/asap7_tech_1x_201209.lef \
	$(LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
	$(foreach cell,$(RAM_CELLS),$(LEF_DIR)/$(cell).lef)
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF*

VERILATOR_LINT = verilator --lint-only -Wall --Mdir $(BUILD)/lint \
	--top-module $(TOP) $(WAIVERS) -f $(MACRO_F) -f $(RTL_F)
# slang's extra group is left out because it objects to a default arm in a
# unique case, which the RTL keeps on purpose.
SLANG_LINT = slang -Wpedantic -Werror --top $(TOP) -f $(MACRO_F) -f $(RTL_F)
PROOF_OVERRIDES := $(addprefix -G,$(PROOF_PARAMS))

TEST_DIR := $(BUILD)/test
TEST_DV = $(MAKE) --no-print-directory -C $(DV) BUILD_DIR=$(abspath $(BUILD))/dv
TEST_TIMEOUT ?= 600
JOBS ?= $(shell nproc)
TESTS = $(shell $(MAKE) -s --no-print-directory -C $(DV) list)
TEST_SIZES = $(shell $(MAKE) -s --no-print-directory -C $(DV) list-sizes)
# the size of a run name, full unless it ends in @<size>
size_of = $(if $(findstring @,$(1)),$(lastword $(subst @, ,$(1))),full)
# Runs start longest first, so that none is left to run alone at the end. The
# order is random_long, the other random tests, then every other test, each
# group by size in the order of SIZES and otherwise in list order. The second
# argument names the groups by a part of their names.
LONG_RUNS ?= random_long random
longest_first = $(shell printf '%s\n' $(1) | awk -v long='$(2)' -v sizes='$(SIZES)' \
	'BEGIN { groups = split(long, word, " "); count = split(sizes, size_name, " "); \
	  for (i = 1; i <= count; i++) rank[size_name[i]] = i - 1 } \
	{ name = $$0; at = index(name, "@"); size = at ? rank[substr(name, at + 1)] : 0; \
	  sub(/@.*/, "", name); \
	  group = groups; for (i = groups; i > 0; i--) if (index(name, word[i])) group = i - 1; \
	  print group, size, NR, $$0 }' | sort -k1,1n -k2,2n -k3,3n | cut -d' ' -f4)

# settings of this makefile do not reach dv/
MAKEOVERRIDES =
unexport TOP RESET RTL_F BUILD DV TEST_TIMEOUT JOBS PLATFORM_DIR PARAMS

.PHONY: all lint lint-verilator lint-slang elab test coverage mutants formal formal-bugs synth pnr \
	model clean \
	lint-verilator-full lint-verilator-proof lint-slang-full lint-slang-proof \
	test-results test-prepare coverage-results formal-list formal-results formal-bug-results FORCE

all: lint elab test

# lint
lint: lint-verilator lint-slang

lint-verilator: lint-verilator-full lint-verilator-proof

lint-slang: lint-slang-full lint-slang-proof

lint-verilator-full:
	$(VERILATOR_LINT)

lint-verilator-proof:
	$(VERILATOR_LINT) $(PROOF_OVERRIDES)

lint-slang-full:
	$(SLANG_LINT)

lint-slang-proof:
	$(SLANG_LINT) $(PROOF_OVERRIDES)

elab:
	$(ELAB)

# tests
# Each test leaves PASS or FAIL in its result file and its output in its log,
# so one failure does not stop the others.
test:
	@$(MAKE) -s --no-print-directory -C $(DV) list > /dev/null || { echo "the test list cannot be read"; exit 1; }
	@[ -n "$(strip $(TESTS))" ] || { echo "the test list is empty"; exit 1; }
	@$(MAKE) --no-print-directory -k -j $(JOBS) BUILD=$(BUILD) DV=$(DV) TEST_TIMEOUT=$(TEST_TIMEOUT) \
	  TESTS='$(TESTS)' test-results
	@passed=0; failed=0; \
	for name in $(TESTS); do \
	  if grep -qsx PASS $(TEST_DIR)/$$name.result; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "FAIL $$name (log in $(TEST_DIR)/$$name.log)"; fi; \
	done; \
	for size in $(TEST_SIZES); do \
	  echo "harness at $$size size: $$(cat $(TEST_DIR)/$$size.form 2> /dev/null || echo not built)"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

.SECONDEXPANSION:
test-results: $$(patsubst %,$(TEST_DIR)/%.result,$$(call longest_first,$$(TESTS),$$(LONG_RUNS)))

# The harness of each size is built once, before any test of that size runs.
# The full-size build runs alone, because the simulator builds a much slower
# form of it when its build step passes a limit of CPU time. The smaller
# builds follow it side by side.
test-prepare:
	@rm -rf $(TEST_DIR)
	@mkdir -p $(TEST_DIR)

test-build-full: test-prepare
$(filter-out test-build-full,$(addprefix test-build-,$(SIZES))): test-build-full

test-build-%:
	@if $(TEST_DV) -s -n build SIZE=$* > /dev/null 2>&1; then \
	  $(TEST_DV) build SIZE=$* > $(TEST_DIR)/$*.build.log 2>&1 || \
	    { tail -20 $(TEST_DIR)/$*.build.log; echo "the harness at $* size did not build"; }; \
	  $(TEST_DV) -s form SIZE=$* > $(TEST_DIR)/$*.form 2> /dev/null; \
	fi

$(TEST_DIR)/%.result: test-build-$$(call size_of,$$*) FORCE
	@timeout $(TEST_TIMEOUT) $(TEST_DV) run T=$* > $(TEST_DIR)/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 124 ]; then echo "stopped after $(TEST_TIMEOUT) s" >> $(TEST_DIR)/$*.log; fi; \
	if [ $$status -eq 0 ]; then echo PASS > $@; else echo FAIL > $@; fi; \
	echo "$$(cat $@) $*"

FORCE:

# mutants
# Rows run only for the units listed here, which are those whose own tests pass.
# Each test of a row also runs on an unchanged copy at the row's size, and a
# row counts as passed only if its test passed there.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_UNITS ?= rtl/bc_bitmap_bank.sv rtl/bc_bank_sram.sv rtl/bc_bank_issue.sv \
	rtl/bc_bank_rmw.sv rtl/bc_bank_window.sv rtl/bc_word_scan.sv \
	rtl/bc_ecc_enc.sv rtl/bc_ecc_dec.sv rtl/bc_reg_port.sv rtl/bc_apb_cfg.sv \
	rtl/bc_doorbell_port.sv rtl/bc_rate_limit.sv rtl/bc_select.sv rtl/bc_deliver.sv rtl/bc_reg_read_buffer.sv \
	rtl/bc_bank_router.sv rtl/bc_coalescer.sv rtl/bc_moderation.sv rtl/bc_remap.sv \
	rtl/bc_gateway.sv rtl/bc_gateway_route.sv rtl/bc_wired_arbiter.sv rtl/bc_steering.sv \
	rtl/bc_power.sv rtl/bc_top.sv
MUTANT_JOBS ?= $(shell nproc)
# no build starts after this many seconds of the step
MUTANT_TIME ?= 1200
# at most two survivors may be waived, each with its reason
MUTANT_WAIVERS := dv/mutants/waivers.tsv
MUTANT_DIR := $(BUILD)/mutants
# id:test:size of each row to run
# The base runs come first in the queue and the full-size rows next, so that
# their builds, made one at a time, start early.
MUTANT_ROWS = $(shell awk -F'\t' -v units=" $(MUTANT_UNITS) " \
	'NR > 1 && index(units, " " $$2 " ") { print $$1 ":" $$7 ":" $$8 }' $(MUTANT_TABLE))

mutants:
	@rm -rf $(MUTANT_DIR)
	@[ -n "$(strip $(MUTANT_ROWS))" ] || { echo "no mutant rows to run"; exit 1; }
	@[ $$(awk 'NR > 1 && NF' $(MUTANT_WAIVERS) | wc -l) -le 2 ] || { echo "more than two waivers"; exit 1; }
	@start=$$(date +%s); \
	export MUTANT_DEADLINE=$$((start + $(MUTANT_TIME))); \
	{ printf '%s\n' $(MUTANT_ROWS) | awk -F: '$$2 != "equivalence" && !seen[$$3 " " $$2]++ { print "base", $$3, $$2 }'; \
	  printf '%s\n' $(MUTANT_ROWS) | awk -F: '{ print ($$3 == "full" ? 0 : 1), $$1 }' | sort -s -k1,1 | cut -d' ' -f2; } | \
	  BUILD=$(BUILD) xargs -P $(MUTANT_JOBS) -L 1 dv/mutants/run.sh; \
	[ -n "$$MUTANT_KEEP" ] || rm -rf $(MUTANT_DIR)/base/*/build; \
	echo "$(words $(MUTANT_ROWS)) rows in $$(( $$(date +%s) - start )) s," \
	  "$$(find $(MUTANT_DIR) -name again.log | wc -l) builds made again alone"; \
	passed=0; failed=0; \
	for row in $(MUTANT_ROWS); do \
	  IFS=: read -r id test size <<< "$$row"; \
	  [ "$$test" = unit_bank ] && base=bank-$$size || base=$$size; \
	  if [ "$$test" != equivalence ] && ! grep -qs '^passed' $(MUTANT_DIR)/base/$$base/$$test.result; then \
	    failed=$$((failed + 1)); echo "FAIL $$id ($$test fails unchanged at $$size, see $(MUTANT_DIR)/base)"; \
	  elif grep -qsE '^(killed|equivalent):' $(MUTANT_DIR)/$$id/result; then passed=$$((passed + 1)); \
	  elif grep -qs '^survived' $(MUTANT_DIR)/$$id/result && \
	    awk -F'\t' -v id=$$id 'NR > 1 && $$1 == id { found = 1 } END { exit !found }' $(MUTANT_WAIVERS); then \
	    passed=$$((passed + 1)); echo "WAIVED $$id (survived, reason in $(MUTANT_WAIVERS))"; \
	  else failed=$$((failed + 1)); echo "FAIL $$id ($$(cat $(MUTANT_DIR)/$$id/result 2> /dev/null || echo did not run))"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# coverage
# Verilator builds with line, branch and cover points run every test of the
# list that uses the harness, each at the smaller of mid and full that the list
# names for it. Mid keeps every unit and all eight banks, so the two builds
# have the same points and their data are merged into one report. Each test,
# each of the two figures and the cover point table is one check.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_WAIVERS := dv/coverage_waivers.tsv
# every cp_ label of these files is a cover point that must be hit or excluded
COVER_SOURCES = $(sort $(wildcard rtl/*.sv dv/bind/*.sv))
COVER_EXCLUSIONS := dv/cover_exclusions.tsv
COVERAGE_MIN ?= 90
COVERAGE_JOBS ?= $(JOBS)
COVERAGE_TESTS = $(shell { $(MAKE) -s --no-print-directory -C $(DV) list; echo; \
	$(MAKE) -s --no-print-directory -C $(DV) list-harness; } | \
	awk '!NF { harness = 1; next } !harness { run[$$0] = 1; next } { print run[$$0 "@mid"] ? $$0 "@mid" : $$0 }')
COVERAGE_DV = $(MAKE) --no-print-directory -C $(DV) COVERAGE=1 BUILD_DIR=$(abspath $(BUILD))/dv \
	COVERAGE_RUNS=$(abspath $(COVERAGE_DIR))/runs

# Verilator names the page of each point after the module and its parameters
# (bc_apb_cfg__pi2), which differ between the sizes, so the parameters are cut
# off before the merge for the points of both builds to meet.
coverage:
	@[ -n "$(strip $(COVERAGE_TESTS))" ] || { echo "the test list is empty"; exit 1; }
	@rm -rf $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)
	@echo "$(words $(filter-out %@mid,$(COVERAGE_TESTS))) tests at full size," \
	  "$(words $(filter %@mid,$(COVERAGE_TESTS))) at mid size"
	@-$(MAKE) --no-print-directory -k -j $(COVERAGE_JOBS) BUILD=$(BUILD) DV=$(DV) \
	  TEST_TIMEOUT=$(TEST_TIMEOUT) coverage-results
	@data=$$(find $(COVERAGE_DIR)/runs -name 'coverage_*.dat' 2> /dev/null | sort); \
	[ -n "$$data" ] && sed -i 's/\(\x01page\x02[^\x01]*\)__[^\x01]*/\1/' $$data && \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$data && \
	python3 dv/coverage_report.py $(COVERAGE_DIR)/merged.dat $(COVERAGE_WAIVERS) \
	  $(COVERAGE_DIR)/rtl.dat $(COVERAGE_DIR)/files.txt && \
	verilator_coverage --report summary $(COVERAGE_DIR)/rtl.dat > $(COVERAGE_DIR)/summary.txt && \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/rtl.dat > /dev/null && \
	cat $(COVERAGE_DIR)/files.txt || { rm -f $(COVERAGE_DIR)/summary.txt; echo "no coverage figures"; }
	@[ -s $(COVERAGE_DIR)/merged.dat ] && \
	python3 dv/coverage_report.py --covers $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/runs \
	  $(COVER_EXCLUSIONS) \
	  $(COVERAGE_DIR)/covers.txt $(COVER_SOURCES) && touch $(COVERAGE_DIR)/covers.pass; \
	cat $(COVERAGE_DIR)/covers.txt 2> /dev/null || echo "no cover point table"
	@echo "slowest tests:"; cat $(COVERAGE_DIR)/*.result 2> /dev/null | sort -k3 -rn | head -5 | \
	  awk '{ print "  " $$2, $$3 " s" }' || true
	@passed=0; failed=0; \
	for name in $(COVERAGE_TESTS); do \
	  if grep -qs '^PASS ' $(COVERAGE_DIR)/$$name.result; then passed=$$((passed + 1)); \
	  elif [ -f $(COVERAGE_DIR)/$$name.result ]; then failed=$$((failed + 1)); \
	    echo "FAIL $$name (log in $(COVERAGE_DIR)/$$name.log)"; \
	  else failed=$$((failed + 1)); size=$${name#*@}; [ "$$size" != "$$name" ] || size=full; \
	    echo "FAIL $$name (did not run, see $(COVERAGE_DIR)/$$size.build.log)"; fi; \
	done; \
	for kind in line branch; do \
	  if awk -v kind=$$kind '$$1 == kind { sub(/.*\(/, ""); sub(/\).*/, ""); split($$0, count, "/"); \
	      hit = count[1] + 0; total = count[2] + 0 } \
	    END { printf "%s coverage %d of %d points (%.1f %%), at least $(COVERAGE_MIN) %% required\n", \
	        kind, hit, total, total ? 100 * hit / total : 0; \
	      exit !(total > 0 && 100 * hit >= $(COVERAGE_MIN) * total) }' $(COVERAGE_DIR)/summary.txt 2> /dev/null; \
	  then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	if [ -f $(COVERAGE_DIR)/covers.pass ]; then passed=$$((passed + 1)); \
	else failed=$$((failed + 1)); echo "FAIL cover points (table in $(COVERAGE_DIR)/covers.txt)"; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

coverage-results: $$(patsubst %,$(COVERAGE_DIR)/%.result,$$(call longest_first,$$(COVERAGE_TESTS),$$(LONG_RUNS)))

# Both builds start at once, and the tests of one size start as soon as its
# build is done. Each build gets half the compiler jobs, because in CI they
# run beside the tests and the proofs, and compiler jobs of the full-size
# model were seen at about 0.8 GB each.
COVERAGE_BUILD_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))

coverage-build-%:
	@start=$$(date +%s); \
	$(COVERAGE_DV) SIZE=$* JOBS=$(COVERAGE_BUILD_JOBS) build > $(COVERAGE_DIR)/$*.build.log 2>&1 || \
	  { tail -20 $(COVERAGE_DIR)/$*.build.log; echo "the coverage build at $* size failed"; exit 1; }; \
	echo "coverage build at $* size $$(( $$(date +%s) - start )) s"

$(COVERAGE_DIR)/%.result: coverage-build-$$(call size_of,$$*) FORCE
	@start=$$(date +%s); \
	timeout $(TEST_TIMEOUT) $(COVERAGE_DV) run T=$* > $(COVERAGE_DIR)/$*.log 2>&1; \
	status=$$?; \
	if [ $$status -eq 124 ]; then echo "stopped after $(TEST_TIMEOUT) s" >> $(COVERAGE_DIR)/$*.log; fi; \
	if [ $$status -eq 0 ] && ! ls $(COVERAGE_DIR)/runs/$(firstword $(subst @, ,$*))/coverage_*.dat > /dev/null 2>&1; \
	then status=1; echo "no coverage data" >> $(COVERAGE_DIR)/$*.log; fi; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "$$result $* $$(( $$(date +%s) - start ))" | tee $@

# formal proofs
# Every task of every harness in dv/formal runs in a folder of its own, all of
# them side by side, and leaves PASS or FAIL in its result file. A proof that
# reaches its limit or ends without a verdict fails. FORMAL_TIMEOUT is the CPU
# time that each process of a proof may take. FORMAL_PROOFS="gateway.level_once
# ..." on the command line runs only the tasks named.
FORMAL_DIR := $(BUILD)/formal
FORMAL_HARNESSES := $(sort $(wildcard dv/formal/*.sby))
FORMAL_PROOFS := $(foreach sby,$(FORMAL_HARNESSES),$(addprefix $(basename $(notdir $(sby))).,\
	$(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z0-9_]*$$/p}' $(sby))))
FORMAL_JOBS ?= $(JOBS)
FORMAL_TIMEOUT ?= 600
# the register port proofs and the bank tasks take the most time, so they start first
LONG_PROOFS ?= register bc_bank
export FORMAL_TIMEOUT

formal:
	@[ -n "$(strip $(FORMAL_PROOFS))" ] || { echo "no proofs in dv/formal"; exit 1; }
	@rm -rf $(FORMAL_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) BUILD=$(BUILD) \
	  FORMAL_PROOFS='$(FORMAL_PROOFS)' formal-results; \
	passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if grep -qs '^PASS ' $(FORMAL_DIR)/$$proof/result; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "formal $$(( $$(date +%s) - start )) s"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-list:
	@printf '%s\n' $(FORMAL_PROOFS)

formal-results: $(patsubst %,$(FORMAL_DIR)/%/result,$(call longest_first,$(FORMAL_PROOFS),$(LONG_PROOFS)))

$(FORMAL_DIR)/%/result: FORCE
	@nice -n 10 dv/formal/run.sh $* $(FORMAL_DIR)/$* > /dev/null 2>&1; \
	cat $@ 2> /dev/null || echo "FAIL $* (no result, see $(FORMAL_DIR)/$*)"

# Deliberate test bugs of dv/formal/bugs.tsv, each applied to a copy of the
# RTL and run against its proof, which must fail with a counterexample. This
# target is not part of CI. FORMAL_BUGS="F50 ..." runs only the rows named.
FORMAL_BUG_TABLE := dv/formal/bugs.tsv
FORMAL_BUG_DIR := $(BUILD)/formal-bugs
FORMAL_BUGS = $(shell awk -F'\t' 'NR > 1 && NF { print $$1 }' $(FORMAL_BUG_TABLE))

formal-bugs:
	@[ -n "$(strip $(FORMAL_BUGS))" ] || { echo "no rows in $(FORMAL_BUG_TABLE)"; exit 1; }
	@rm -rf $(FORMAL_BUG_DIR)
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) BUILD=$(BUILD) \
	  FORMAL_BUGS='$(FORMAL_BUGS)' formal-bug-results; \
	passed=0; failed=0; \
	for bug in $(FORMAL_BUGS); do \
	  if grep -qs '^caught ' $(FORMAL_BUG_DIR)/$$bug/verdict; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-bug-results: $(patsubst %,$(FORMAL_BUG_DIR)/%/verdict,$(FORMAL_BUGS))

$(FORMAL_BUG_DIR)/%/verdict: FORCE
	@nice -n 10 dv/formal/bug.sh $(FORMAL_BUG_TABLE) $* $(FORMAL_BUG_DIR)/$* > /dev/null 2>&1; \
	cat $@ 2> /dev/null || echo "missed $* (no verdict, see $(FORMAL_BUG_DIR)/$*)"

# synthesis
synth: export SYNTH_TOP = $(TOP)
synth: export SYNTH_FILELIST = $(RTL_F)
synth: export SYNTH_PARAMS = $(PARAMS)
synth: export SYNTH_RESET = $(RESET)
synth: export SYNTH_LIBS = $(SLOW_LIBS) $(RAM_LIBS)
synth: export SYNTH_LEFS = $(LEFS)
synth: export SYNTH_DONT_USE = $(DONT_USE)
synth: export SYNTH_SDC = $(SDC)
synth: export SYNTH_OUT = $(BUILD)/synth
synth: export SYNTH_THREADS = $(shell nproc)
synth: export SYNTH_PATHS = 20
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH) 2>&1 | tee $(BUILD)/synth/synth.log
	@cat $(BUILD)/synth/results.rpt $(BUILD)/synth/endpoints.rpt

# layout
# Each run is synthesized and then placed and routed by the stock flow under
# syn/config.mk. The whole design is past the specification's cell limit for
# a layout in one piece, so the top runs at a reduced size and the units
# whose paths shrink with it run alone at full size.
PNR_RUNS ?= select remap route steering arbiter moderation deliver lines power config \
	doorbell remote register router top
PNR_TOP_top := bc_top
PNR_PARAMS_top := NUM_CORES=1 FILES_PER_CORE=4 NUM_IDS=1024 NUM_BANKS=1 NUM_WIRED=4 \
	NUM_CORE_SETS=2
PNR_TOP_select := bc_select
PNR_TOP_remap := bc_remap
PNR_TOP_route := bc_gateway_route
PNR_TOP_steering := bc_steering
PNR_TOP_arbiter := bc_wired_arbiter
PNR_TOP_moderation := bc_moderation
PNR_TOP_deliver := bc_deliver
PNR_TOP_lines := bc_line_router
PNR_TOP_power := bc_power
PNR_TOP_config := bc_apb_cfg
PNR_TOP_doorbell := bc_doorbell_port
PNR_TOP_remote := bc_doorbell_port
PNR_PARAMS_remote := REMOTE=1
PNR_TOP_register := bc_reg_port
PNR_TOP_router := bc_bank_router
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 4

pnr: $(addprefix pnr-,$(PNR_RUNS))
	python3 syn/layout_figures.py $(addprefix $(PNR_DIR)/,$(PNR_RUNS))

# The flow is started afresh each time, because it would otherwise redo every
# stage after the copy of the netlist anyway.
pnr-%:
	rm -rf $(PNR_DIR)/$*
	$(MAKE) --no-print-directory synth BUILD=$(PNR_DIR)/$* TOP=$(PNR_TOP_$*) \
	  PARAMS="$(PNR_PARAMS_$*)" SDC=syn/layout.sdc SYNTH_THREADS=$(PNR_CORES) > /dev/null
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$*) \
	  LAYOUT_RUN=$* LAYOUT_TOP=$(PNR_TOP_$*) \
	  LAYOUT_NETLIST=$(abspath $(PNR_DIR)/$*/synth/$(PNR_TOP_$*).v) \
	  OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(PNR_CORES) > $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { tail -20 $(PNR_DIR)/$*/flow.log; exit 1; }
	cp $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v $(PNR_DIR)/$*/$(PNR_TOP_$*).v
	cp $(PNR_DIR)/$*/results/asap7/$*/base/6_final.sdc $(PNR_DIR)/$*/$(PNR_TOP_$*).sdc
	echo "$(PNR_TOP_$*) $(PNR_PARAMS_$*)" > $(PNR_DIR)/$*/params.txt

model:
	$(MAKE) -C dv/murphi

# netlist equivalence
# Each routed netlist of the layout run is proved equal to the RTL at the
# parameters that its run folder names in params.txt (top, then NAME=VALUE).
# The inner stages of its synthesis, where the run kept them, guide the proof.
# In the top the wired sources clock their own edge capture cells, so each of
# them is a clock of the check.
.PHONY: equiv gate gate-smoke gate-reset
ROUTED_DIR ?= $(BUILD)/pnr
EQUIV_DIR := $(BUILD)/equiv
EQUIV_RUNS = $(sort $(patsubst $(ROUTED_DIR)/%/params.txt,%,$(wildcard $(ROUTED_DIR)/*/params.txt)))

equiv: export EQUIV_LIBS = $(SLOW_LIBS) $(RAM_LIBS)
equiv:
	@rm -rf $(EQUIV_DIR)
	@mkdir -p $(EQUIV_DIR)
	@[ -n "$(strip $(EQUIV_RUNS))" ] || \
	  { echo "no routed netlist in $(ROUTED_DIR)"; echo "0 passed, 1 failed"; exit 1; }
	@passed=0; failed=0; \
	for run in $(EQUIV_RUNS); do \
	  set -- $$(cat $(ROUTED_DIR)/$$run/params.txt); top=$$1; shift; \
	  hints=$(ROUTED_DIR)/$$run/stages; [ -d $$hints ] || hints=; \
	  clocks=i_clk; \
	  if [ $$top = bc_top ]; then \
	    wired=$$(printf '%s\n' "$$@" | sed -n 's/^NUM_WIRED=//p'); \
	    for ((source = 0; source < $${wired:-256}; source++)); do clocks="$$clocks i_wired[$$source]"; done; \
	  fi; \
	  start=$$(date +%s); \
	  EQUIV_HINTS=$$hints EQUIV_CLOCKS="$$clocks" $(EQUIV_NETLIST) $(EQUIV_DIR)/$$run $$top \
	    $(ROUTED_DIR)/$$run/$$top.v $(RTL_F) "$$@" > $(EQUIV_DIR)/$$run.log 2>&1; \
	  status=$$?; \
	  if [ $$status -eq 0 ]; then passed=$$((passed + 1)); result=PASS; \
	  else failed=$$((failed + 1)); result=FAIL; fi; \
	  verdict=$$(tail -1 $(EQUIV_DIR)/$$run.log); \
	  echo "$$result $$run ($$top, $${*:-full size}) $$(( $$(date +%s) - start )) s: $${verdict%%:*}"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# gate-level runs of the full-size netlist of make synth
# The top-level harness runs the smoke test on the netlist, and a four-state
# testbench checks that every control output is known from the first edge of
# reset to the end of initialization.
GATE_DIR := $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_TESTS ?= smoke
CELL_DIR ?= $(PLATFORM_DIR)/verilog/stdcell
GATE_CELLS := $(addprefix $(CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
	asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_SIMPLE_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v empty.v)
GATE_RAMS := $(filter %/bc_fakeram_model.sv $(addprefix %/,$(addsuffix .sv,$(RAM_CELLS))),$(MACRO_MODELS))
GATE_DV = $(MAKE) --no-print-directory -C $(DV) GATE=1 NETLIST=$(abspath $(GATE_NETLIST)) \
	BUILD_DIR=$(abspath $(BUILD))/dv CELL_DIR=$(CELL_DIR)

gate:
	@rm -rf $(GATE_DIR)
	@mkdir -p $(GATE_DIR)
	@-$(MAKE) --no-print-directory -k BUILD=$(BUILD) DV=$(DV) TOP=$(TOP) PARAMS="$(PARAMS)" \
	  JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) GATE_NETLIST=$(GATE_NETLIST) \
	  GATE_TESTS="$(GATE_TESTS)" CELL_DIR=$(CELL_DIR) gate-smoke gate-reset
	@passed=$$(cat $(GATE_DIR)/*.result 2> /dev/null | grep -c '^PASS'); \
	failed=$$(cat $(GATE_DIR)/*.result 2> /dev/null | grep -c '^FAIL'); \
	outputs=$$(cat $(GATE_DIR)/reset.count 2> /dev/null); \
	expected=$$(( $(words $(GATE_TESTS)) + $${outputs:-1} )); \
	missing=$$(( expected - passed - failed )); \
	[ $$missing -le 0 ] || { failed=$$((failed + missing)); echo "$$missing checks did not run"; }; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

gate-smoke:
	@mkdir -p $(GATE_DIR)
	@[ -f $(GATE_NETLIST) ] || { echo "no netlist $(GATE_NETLIST), run make synth first"; \
	  echo "FAIL build" > $(GATE_DIR)/smoke.result; exit 1; }
	@start=$$(date +%s); \
	$(GATE_DV) JOBS=$(JOBS) build > $(GATE_DIR)/build.log 2>&1 || \
	  { tail -20 $(GATE_DIR)/build.log; echo "FAIL build" > $(GATE_DIR)/smoke.result; exit 1; }; \
	echo "harness built around $(GATE_NETLIST) in $$(( $$(date +%s) - start )) s"
	@for name in $(GATE_TESTS); do \
	  start=$$(date +%s); \
	  if timeout $(TEST_TIMEOUT) $(GATE_DV) run T=$$name > $(GATE_DIR)/$$name.log 2>&1; then result=PASS; \
	  else result=FAIL; fi; \
	  echo "$$result $$name $$(( $$(date +%s) - start )) s" | tee -a $(GATE_DIR)/smoke.result; \
	done

# The testbench sizes itself from the same parameters as the netlist.
gate-reset:
	@mkdir -p $(GATE_DIR)/reset
	@[ -f $(GATE_NETLIST) ] || { echo "no netlist $(GATE_NETLIST), run make synth first"; \
	  echo "FAIL reset" > $(GATE_DIR)/reset.result; exit 1; }
	@start=$$(date +%s); \
	cd $(GATE_DIR)/reset && timeout $(TEST_TIMEOUT) $(SIM_GATE_RUN) --top bc_reset_x_tb \
	  $(addprefix -G,$(filter-out NUM_CORE_SETS=%,$(PARAMS))) $(abspath $(GATE_NETLIST)) \
	  $(GATE_CELLS) $(abspath $(GATE_RAMS) dv/gate/bc_reset_x_tb.sv) --seed 1 > sim.log 2>&1; \
	status=$$?; \
	echo "four-state run of $(GATE_NETLIST) ended with $$status after $$(( $$(date +%s) - start )) s"; \
	grep -E '^(PASS|FAIL) ' sim.log | sed 's/$$/ known from reset/' | tee ../reset.result; \
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' sim.log | awk '{ print $$1 + $$3 }' > ../reset.count; \
	if [ $$status -ne 0 ] && ! grep -q '^FAIL' ../reset.result; then \
	  echo "FAIL four-state run (exit $$status, see $(GATE_DIR)/reset/sim.log)" | tee -a ../reset.result; fi

clean:
	rm -rf $(BUILD)
	-$(MAKE) -C $(DV) clean

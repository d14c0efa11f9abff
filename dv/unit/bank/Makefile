ROOT := $(abspath ../../..)

-include $(ROOT)/tools/tools.mk

# SIM=team builds the same bench with the team simulator's Verilator front end
SIM ?= verilator
ifeq ($(SIM),team)
VERILATE = $(SIM_VERILATE)
else
VERILATE = verilator
endif

BUILD := $(ROOT)/build/bank/$(SIM)
RTL := $(ROOT)/rtl
MACROS := $(ROOT)/dv/macros
WRAPPERS ?= $(RTL)/bc_sram_1rw.sv $(RTL)/bc_clock_gate.sv $(MACROS)/bc_fakeram_model.sv \
	$(MACROS)/fakeram_256x128.sv $(MACROS)/fakeram_256x64.sv $(MACROS)/fakeram7_256x32.sv \
	$(MACROS)/ICGx1_ASAP7_75t_R.sv
SOURCES := $(RTL)/bc_pkg.sv $(RTL)/bc_bank_pkg.sv $(RTL)/bc_ecc_enc.sv $(RTL)/bc_ecc_dec.sv \
	$(RTL)/bc_word_scan.sv $(RTL)/bc_bank_window.sv $(WRAPPERS) $(RTL)/bc_bank_sram.sv \
	$(RTL)/bc_bank_issue.sv $(RTL)/bc_bank_rmw.sv $(RTL)/bc_bitmap_bank.sv bank_tb.sv
SEED ?= 1
CONFIGS := small full

# the small bank has few rows, so operations meet on one row often
small_PARAMS := BANK=1 NUM_CORES=4 FILES_PER_CORE=4 NUM_IDS=256 NUM_BANKS=2
full_PARAMS := BANK=5 NUM_CORES=128 FILES_PER_CORE=4 NUM_IDS=1024 NUM_BANKS=8

BINARIES := $(foreach c,$(CONFIGS),$(BUILD)/$(c)/Vbank_tb)

.PHONY: build run clean
build: $(BINARIES)

$(BUILD)/%/Vbank_tb: $(SOURCES) bank_bench.cpp Makefile
	@mkdir -p $(BUILD)/$*/obj
	$(VERILATE) --cc --exe --build -j 0 --assert -Wall --top-module bank_tb $(RTL)/lint_waivers.vlt \
		$(addprefix -G,$($*_PARAMS)) -CFLAGS "-O1 $(addprefix -D,$($*_PARAMS))" \
		--Mdir $(BUILD)/$*/obj -o $@ $(SOURCES) $(abspath bank_bench.cpp)

run: $(BINARIES)
	@status=0; \
	for c in $(CONFIGS); do \
	  $(BUILD)/$$c/Vbank_tb $(SEED) > $(BUILD)/$$c/run.log 2>&1 || status=1; \
	  grep -v ' passed, ' $(BUILD)/$$c/run.log | sed "s/^/$$c: /"; \
	done; \
	pass=$$(cat $(foreach c,$(CONFIGS),$(BUILD)/$(c)/run.log) | grep -c '^PASS '); \
	fail=$$(cat $(foreach c,$(CONFIGS),$(BUILD)/$(c)/run.log) | grep -c '^FAIL '); \
	if [ $$status -ne 0 ] && [ $$fail -eq 0 ]; then fail=1; fi; \
	echo "$$pass passed, $$fail failed"; \
	[ $$status -eq 0 ] && [ $$fail -eq 0 ]

clean:
	rm -rf $(BUILD)

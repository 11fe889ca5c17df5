# Armadale-PBM

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := help

FLOW_HOME ?= /opt/orfs/flow
TOP := pbm_top
SIM_LIST := rtl/pbm_sim.f
ASAP7_LIST := rtl/pbm_asap7.f
MACRO_MODEL := dv/models/fakeregfile_128x64.sv
MACRO_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
WAIVERS := lint/verilator.vlt
BUILD := build
SV_FILES = $(shell find rtl dv -path dv/tests/fixtures -prune -o \( -name '*.sv' -o -name '*.svh' \) -print | sort)

export TMPDIR ?= /tmp

# Fail early on a missing tool
need = @command -v $(1) >/dev/null || { echo "error: $(1) not found on PATH"; exit 1; }

# Unused and undriven signals are left to Verilator, whose waivers are in
# $(WAIVERS), so slang needs none.
SLANG_FLAGS := -Wextra -Werror --error-limit=0

LINT_STEPS := lint-verilator-sim lint-verilator-asap7 lint-slang-sim lint-slang-asap7
ELAB_STEPS := elab-sim elab-asap7

.PHONY: help lint $(LINT_STEPS) elab $(ELAB_STEPS) test mutants model format format-check

help:
	@echo "targets: lint elab test mutants model synth synth-report pnr pnr-UNIT pnr-report-UNIT format format-check"

# Run every lint step and report each one
lint:
	@failed=""; \
	for step in $(LINT_STEPS); do \
	  echo "lint: $$step"; \
	  if $(MAKE) --no-print-directory $$step; then echo "lint: $$step passed"; \
	  else echo "lint: $$step FAILED"; failed="$$failed $$step"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "lint failed:$$failed"; exit 1; fi; \
	echo "lint passed"

lint-verilator-sim:
	$(call need,verilator)
	verilator --lint-only -Wall --top-module $(TOP) $(WAIVERS) -f $(SIM_LIST)

lint-verilator-asap7:
	$(call need,verilator)
	verilator --lint-only -Wall --top-module $(TOP) $(WAIVERS) -f $(ASAP7_LIST) $(MACRO_MODEL)

lint-slang-sim:
	$(call need,slang)
	slang --top $(TOP) $(SLANG_FLAGS) -f $(SIM_LIST)

lint-slang-asap7:
	$(call need,slang)
	slang --top $(TOP) $(SLANG_FLAGS) -f $(ASAP7_LIST) $(MACRO_MODEL)

# Elaborate each build and look for latches, loops and bad drivers
elab:
	@failed=""; \
	for step in $(ELAB_STEPS); do \
	  echo "elab: $$step"; \
	  if $(MAKE) --no-print-directory $$step; then echo "elab: $$step passed"; \
	  else echo "elab: $$step FAILED"; failed="$$failed $$step"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "elab failed:$$failed"; exit 1; fi; \
	echo "elab passed"

# Yosys reads undriven variables as constant x, so those are found in the
# netlist text as buffers from an all-x constant.
UNDRIVEN_AWK := /^ *cell [$$]buf /{ buf = 1; a = "" } \
  buf && /connect [\\]A /{ a = $$3 } \
  buf && /connect [\\]Y / && a ~ /^[0-9]+.x+$$/{ print "undriven: " $$3 " " $$4 } \
  /^ *end$$/{ buf = 0 }

ELAB_SCRIPT = hierarchy -check -top $(TOP); proc; \
  write_rtlil $(BUILD)/elab/$@.il; \
  tee -q -o $(BUILD)/elab/$@.latches select -list t:\$$dlatch t:\$$adlatch; \
  tee -q -o $(BUILD)/elab/$@.check check; \
  select -assert-none t:\$$dlatch t:\$$adlatch; \
  check -assert

elab-sim: ELAB_READ = read_slang -DSYNTHESIS -f $(SIM_LIST) --top $(TOP)
elab-asap7: ELAB_READ = read_liberty -lib $(MACRO_LIB); read_slang -DSYNTHESIS -f $(ASAP7_LIST) --top $(TOP)

elab-asap7: $(MACRO_LIB)

$(MACRO_LIB):
	@echo "error: $@ not found, FLOW_HOME must point to the OpenROAD flow"; exit 1

$(ELAB_STEPS):
	$(call need,yosys)
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/$@.*
	@status=0; \
	yosys -q -l $(BUILD)/elab/$@.log -p "$(ELAB_READ); $(ELAB_SCRIPT)" >/dev/null || status=$$?; \
	echo "$@: yosys exit $$status, log in $(BUILD)/elab/$@.log"; \
	if [ ! -f $(BUILD)/elab/$@.check ]; then \
	  { grep -E "ERROR|error:" $(BUILD)/elab/$@.log || true; } | head -20; \
	  echo "$@: elaboration failed, nothing was checked"; exit 1; \
	fi; \
	awk '$(UNDRIVEN_AWK)' $(BUILD)/elab/$@.il > $(BUILD)/elab/$@.undriven; \
	echo "$@: $$(grep -c . $(BUILD)/elab/$@.latches) latches"; \
	sed 's/^/latch: /' $(BUILD)/elab/$@.latches; \
	echo "$@: $$(grep -c . $(BUILD)/elab/$@.undriven) undriven variables"; \
	cat $(BUILD)/elab/$@.undriven; \
	{ grep -E "^(Warning|Found)" $(BUILD)/elab/$@.check || true; } | sort | uniq -c | sort -rn; \
	if [ $$status -ne 0 ] || [ -s $(BUILD)/elab/$@.undriven ]; then exit 1; fi

test:
	$(call need,python3)
	$(call need,verilator)
	python3 dv/run_tests.py

# Run every mutant that has a test against that test
mutants:
	$(call need,python3)
	python3 dv/mutants/run.py

model:
	$(MAKE) -C model

format:
	$(call need,verible-verilog-format)
	verible-verilog-format --inplace $(SV_FILES)

format-check:
	$(call need,verible-verilog-format)
	verible-verilog-format --verify --inplace $(SV_FILES)

# Synthesize the full-size design and time it at the slow and fast corners
# SYNTH_TOP names one unit or submodule to synthesize on its own instead.
# A flow run that takes longer than SYNTH_TIMEOUT seconds is stopped and
# fails the target.
SYNTH_TOP ?= $(TOP)
SYNTH_TIMEOUT ?= 7200
SYNTH_WORK := $(CURDIR)/$(BUILD)/synth/$(SYNTH_TOP)
SYNTH_RESULTS := $(SYNTH_WORK)/results/asap7/pbm/base
SYNTH_UNIT_ARGS := $(if $(filter $(TOP),$(SYNTH_TOP)),,DESIGN_NAME=$(SYNTH_TOP) SYNTH_KEEP_MODULES=)
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(SYNTH_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_WORK) NUM_CORES=4 $(SYNTH_UNIT_ARGS)

.PHONY: synth
synth: $(MACRO_LIB)
	$(call need,yosys)
	$(call need,openroad)
	$(call need,timeout)
	@mkdir -p $(SYNTH_WORK)
	rm -rf $(addprefix $(SYNTH_WORK)/,logs objects reports results report.txt sta.log)
	@status=0; timeout $(SYNTH_TIMEOUT) $(SYNTH_FLOW) synth || status=$$?; \
	if [ $$status -eq 124 ]; then \
	  echo "synth: $(SYNTH_TOP) did not finish within $(SYNTH_TIMEOUT) s"; exit 1; \
	elif [ $$status -ne 0 ]; then \
	  echo "synth: the flow failed with exit status $$status"; exit 1; \
	fi
	$(MAKE) --no-print-directory synth-report

# Buffer the netlist of the last synth run and time it at the WC and BC corners
.PHONY: synth-report
synth-report:
	$(call need,openroad)
	@echo "synth: timing the netlist at the WC and BC corners, log in $(SYNTH_WORK)/sta.log"
	REPORT_WC_LIBS="$$($(SYNTH_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  REPORT_BC_LIBS="$$($(SYNTH_FLOW) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  REPORT_DONT_USE="$$($(SYNTH_FLOW) print-DONT_USE_CELLS | sed -n 's/^DONT_USE_CELLS: //p')" \
	  REPORT_ODB=$(SYNTH_RESULTS)/1_synth.odb REPORT_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v \
	  REPORT_SDC=$(SYNTH_RESULTS)/1_2_yosys.sdc REPORT_FILE=$(SYNTH_WORK)/report.txt \
	  REPORT_TOP=$(SYNTH_TOP) \
	  openroad -no_init -no_splash -exit syn/report.tcl > $(SYNTH_WORK)/sta.log 2>&1 \
	  || { grep -v "^\[\?WARNING\|^Warning" $(SYNTH_WORK)/sta.log | tail -20; exit 1; }
	syn/check_report.sh $(SYNTH_WORK)/report.txt $(SYNTH_TOP)

# Lay out every unit and check each layout
# Units of over 40,000 cells are laid out at the reduced size below, the
# others whole. PNR_JOBS layouts run at once, each on PNR_CORES threads, but
# only one at a time routes in detail, which takes up to 20 GB. The flow
# itself runs one step at a time, because its step outputs are not all
# declared to make.
PNR_UNITS := pbm_regs pbm_lookahead pbm_mem_port pbm_ingress pbm_page_alloc \
  pbm_head_egress pbm_replenish pbm_tail_writer
PNR_REDUCED := pbm_ingress pbm_head_egress pbm_replenish pbm_tail_writer
PNR_REDUCED_DEFINES := -DPBM_MAX_QUEUES=64 -DPBM_CELL_SLOTS=512 -DPBM_NUM_PAGES=1024 \
  -DPBM_CELL_BITS=128
PNR_JOBS ?= 3
PNR_CORES ?= 8
PNR_TIMEOUT ?= 14400
PNR_WORK = $(CURDIR)/$(BUILD)/pnr/$*
PNR_RESULTS = $(PNR_WORK)/results/asap7/pbm/base
PNR_DEFINES = $(if $(filter $*,$(PNR_REDUCED)),$(PNR_REDUCED_DEFINES))
PNR_FLOW = $(MAKE) --no-print-directory -j1 -S -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) \
  DESIGN_NAME=$* SYNTH_KEEP_MODULES= VERILOG_DEFINES="$(PNR_DEFINES)"

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-report-,$(PNR_UNITS))
pnr:
	@rm -f $(addsuffix /verdict,$(addprefix $(BUILD)/pnr/,$(PNR_UNITS)))
	-@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS))
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  verdict=$$(cat $(BUILD)/pnr/$$unit/verdict 2>/dev/null || echo "no verdict"); \
	  echo "pnr: $$unit $$verdict"; \
	  [ "$$verdict" = passed ] || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi; \
	echo "pnr passed"

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(MACRO_LIB)
	$(call need,yosys)
	$(call need,openroad)
	$(call need,timeout)
	$(call need,flock)
	@mkdir -p $(PNR_WORK)
	rm -rf $(addprefix $(PNR_WORK)/,logs objects reports results report.txt check.log verdict)
	@echo "pnr: laying out $* $(if $(PNR_DEFINES),at $(PNR_DEFINES),at full size), log in $(PNR_WORK)/flow.log"
	@status=0; { timeout $(PNR_TIMEOUT) $(PNR_FLOW) grt && \
	  flock $(CURDIR)/$(BUILD)/pnr/route.lock timeout $(PNR_TIMEOUT) $(PNR_FLOW) finish; } \
	  > $(PNR_WORK)/flow.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ]; then \
	  tail -20 $(PNR_WORK)/flow.log; \
	  if [ $$status -eq 124 ]; then verdict="did not finish within $(PNR_TIMEOUT) s"; \
	  else verdict="flow failed with exit status $$status"; fi; \
	  echo "$$verdict" > $(PNR_WORK)/verdict; echo "pnr: $* $$verdict"; exit 1; \
	fi
	@$(MAKE) --no-print-directory pnr-report-$*

# Check the last layout of one unit
$(addprefix pnr-report-,$(PNR_UNITS)): pnr-report-%:
	$(call need,openroad)
	@echo "pnr: checking $*, report in $(PNR_WORK)/report.txt"
	@status=0; \
	PNR_WC_LIBS="$$($(PNR_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  PNR_BC_LIBS="$$($(PNR_FLOW) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	  PNR_RESULTS=$(PNR_RESULTS) PNR_REPORTS=$(PNR_WORK)/reports/asap7/pbm/base \
	  PNR_REPORT=$(PNR_WORK)/report.txt PNR_TOP=$* \
	  PNR_SIZE="$(if $(PNR_DEFINES),reduced to $(PNR_DEFINES),full)" \
	  openroad -no_init -no_splash -exit syn/pnr_report.tcl > $(PNR_WORK)/check.log 2>&1 || status=$$?; \
	grep '^pnr: ' $(PNR_WORK)/check.log || true; \
	if [ $$status -ne 0 ]; then \
	  grep -q '^pnr: ' $(PNR_WORK)/check.log || tail -20 $(PNR_WORK)/check.log; \
	  echo "layout check failed" > $(PNR_WORK)/verdict; exit 1; \
	fi; \
	echo passed > $(PNR_WORK)/verdict; echo "pnr: $* passed"

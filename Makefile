# Malaga-TM build flow

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-print-directory

include tools/tools.mk
include syn/synth.mk

BUILD  ?= build
PYTHON ?= python3
JOBS   ?= $(shell nproc)

# Design and file lists
TOP          ?= mtm_top
TOP_LIST     := rtl/mtm_top.f
COMMON_LIST  := rtl/mtm_common.f
MACRO_MODELS := rtl/common/mtm_sram_macros_bb.v
FILELIST     := $(PYTHON) dv/lint/filelist.py

# Formal-size build of the top
FORMAL_PARAMS := QUEUE_W=2 BEAM_W=1 BUF_W=4 REC_W=3 ENT_W=3 POLICER_W=2 GROUP_W=2

# Open tools
VERILATOR ?= verilator
SLANG     ?= slang
RUMUR     ?= rumur
CC        ?= cc

# Lint waivers: Verilator control files (*.vlt) and slang option files (*.slang),
# each waiver with a comment above it that gives its reason
VERILATOR_WAIVERS = $(sort $(wildcard dv/lint/*.vlt))
SLANG_WAIVERS     = $(addprefix -f ,$(sort $(wildcard dv/lint/*.slang)))
VERILATOR_LINT    = $(VERILATOR) --lint-only -Wall --quiet $(VERILATOR_WAIVERS)
SLANG_LINT        = $(SLANG) --quiet -Wextra -Werror $(SLANG_WAIVERS)

# Murphi models
MODEL_LIMIT  ?= 300
MODEL_CFLAGS := -O2 -mcx16

.PHONY: help lint lint-common lint-top elab elab-common elab-top test coverage synth model \
	formal mutants pnr equiv equiv-units clean longrun

help:
	@echo "CI targets:    lint elab test mutants formal coverage"
	@echo "Other targets: synth model pnr equiv equiv-units equiv-routed signoff-units gatesim clean"
	@echo "               longrun (the long runs of dv/tests_long.list)"
	@echo "Settings:      TESTS='<name> ...' runs those tests, JOBS=<n>"
	@echo "               PROOFS='<name> ...' runs those proofs of dv/formal"
	@echo "               MUTANTS='<id> ...' runs those rows of the mutant table"
	@echo "               TOP=<module> and SYNTH_PARAMS='<name>=<value> ...' for synth,"
	@echo "               pnr and equiv of one block, for example"
	@echo "               make synth pnr equiv TOP=mtm_fifo"
	@echo "               PDK_ROOT and FLOW_HOME locate the kit and the layout flow"

# Lint
#
# The common blocks are linted one by one, the top at full and at formal size.
# A file that a list names but that does not exist fails the target.
lint:
	@$(MAKE) -k lint-common lint-top

lint-common: | $(BUILD)/lint
	@echo "=== lint: common blocks ($(COMMON_LIST))"
	@$(FILELIST) check $(COMMON_LIST)
	@status=0; \
	for module in $$($(FILELIST) modules $(COMMON_LIST) --exclude $(MACRO_MODELS)); do \
	  echo "--- $$module"; \
	  $(VERILATOR_LINT) --top-module $$module -f $(COMMON_LIST) \
	    2>&1 | tee $(BUILD)/lint/verilator_$$module.log || status=1; \
	  $(SLANG_LINT) --top $$module -f $(COMMON_LIST) \
	    2>&1 | tee $(BUILD)/lint/slang_$$module.log || status=1; \
	done; \
	exit $$status

lint-top: | $(BUILD)/lint
	@echo "=== lint: $(TOP) full size ($(TOP_LIST))"
	@$(FILELIST) check $(TOP_LIST)
	@status=0; \
	$(VERILATOR_LINT) --top-module mtm_top -f $(TOP_LIST) \
	  2>&1 | tee $(BUILD)/lint/verilator_full.log || status=1; \
	$(SLANG_LINT) --top mtm_top -f $(TOP_LIST) \
	  2>&1 | tee $(BUILD)/lint/slang_full.log || status=1; \
	echo "=== lint: mtm_top as synthesis reads it, SRAM macros as black boxes"; \
	$(VERILATOR_LINT) --top-module mtm_top -DSYNTHESIS -f $(TOP_LIST) $(MACRO_MODELS) \
	  2>&1 | tee $(BUILD)/lint/verilator_synthesis.log || status=1; \
	$(SLANG_LINT) --top mtm_top -DSYNTHESIS -f $(TOP_LIST) $(MACRO_MODELS) \
	  2>&1 | tee $(BUILD)/lint/slang_synthesis.log || status=1; \
	echo "=== lint: mtm_top formal size ($(FORMAL_PARAMS))"; \
	$(VERILATOR_LINT) --top-module mtm_top $(addprefix -G,$(FORMAL_PARAMS)) -f $(TOP_LIST) \
	  2>&1 | tee $(BUILD)/lint/verilator_formal.log || status=1; \
	$(SLANG_LINT) --top mtm_top $(addprefix -G ,$(FORMAL_PARAMS)) -f $(TOP_LIST) \
	  2>&1 | tee $(BUILD)/lint/slang_formal.log || status=1; \
	if [ $$status = 0 ]; then echo "lint: PASS"; else echo "lint: FAIL"; fi; \
	exit $$status

# Elaboration by synthesis
elab:
	@$(MAKE) -k elab-common elab-top

elab-common:
	@echo "=== elab: common blocks ($(COMMON_LIST))"
	@$(FILELIST) check $(COMMON_LIST)
	@status=0; \
	for module in $$($(FILELIST) modules $(COMMON_LIST) --exclude $(MACRO_MODELS)); do \
	  $(ELAB) --top $$module --filelist $(COMMON_LIST) --macros $(MACRO_MODELS) \
	    --out $(BUILD)/elab/$$module || status=1; \
	done; \
	exit $$status

elab-top:
	@echo "=== elab: mtm_top full and formal size ($(TOP_LIST))"
	@$(FILELIST) check $(TOP_LIST)
	@status=0; \
	$(ELAB) --top mtm_top --filelist $(TOP_LIST) --macros $(MACRO_MODELS) \
	  --out $(BUILD)/elab/full || status=1; \
	$(ELAB) --top mtm_top --filelist $(TOP_LIST) --macros $(MACRO_MODELS) \
	  $(addprefix --param ,$(FORMAL_PARAMS)) --out $(BUILD)/elab/formal || status=1; \
	exit $$status

# Simulation regression
test:
	@echo "=== test: reference model self-test"
	@$(PYTHON) dv/model/test_model.py
	@echo "=== test: dv/tests.list, $(JOBS) jobs"
	@$(PYTHON) dv/run_tests.py --jobs $(JOBS) --out $(BUILD)/test $(addprefix --only ,$(TESTS))

# Line and branch coverage of the passing tests under Verilator. The runs that take
# longest there start first: the soft reset sequences, which run five times as long
# as in the simulator, the largest scenario and the scheduler fuzz whose replay takes
# about 600 s.
COVERAGE_FIRST ?= top_mc_softrst_phase top_mc_softrst_phase_seed2 top_softrst_phase \
	top_softrst_phase_seed2 top_exhaust_buffers top_sched_fuzz_strict_arrivals

coverage:
	@echo "=== coverage: dv/tests.list under Verilator, $(JOBS) jobs"
	@command -v $(VERILATOR) >/dev/null || { echo "coverage: $(VERILATOR) not found"; exit 1; }
	@$(PYTHON) dv/coverage/run.py --jobs $(JOBS) --out $(BUILD)/coverage \
	  $(addprefix --first ,$(COVERAGE_FIRST)) $(addprefix --only ,$(TESTS))

# Long runs outside CI, with their scenarios generated into the build folder
longrun:
	@echo "=== longrun: scenarios of dv/tests/gen_shape.py --long"
	@$(PYTHON) dv/tests/gen_shape.py --long --out $(BUILD)/cases_long
	@echo "=== longrun: scenarios of dv/tests/gen_admit.py --long"
	@$(PYTHON) dv/tests/gen_admit.py --long --out $(BUILD)/cases_long
	@echo "=== longrun: scenarios of dv/tests/gen_sched_fuzz.py --long"
	@$(PYTHON) dv/tests/gen_sched_fuzz.py --long --out $(BUILD)/cases_long
	@echo "=== longrun: dv/tests_long.list, $(JOBS) jobs"
	@$(PYTHON) dv/run_tests.py --list dv/tests_long.list --jobs $(JOBS) --out $(BUILD)/longrun \
	  $(addprefix --only ,$(TESTS))

# Synthesis at full size, or of one block with TOP=<module>
SYNTH_LIST ?= $(if $(wildcard rtl/common/$(TOP).v),$(COMMON_LIST),$(TOP_LIST))
SYNTH_DIR  ?= $(BUILD)/synth$(if $(filter mtm_top,$(TOP)),,/$(TOP))

synth:
	@echo "=== synth: $(TOP) ($(SYNTH_LIST))"
	@$(FILELIST) check $(SYNTH_LIST)
	@$(SYNTH) --top $(TOP) --filelist $(SYNTH_LIST) --exclude $(MACRO_MODELS) \
	  --sdc $(SYNTH_SDC) --out $(SYNTH_DIR) --flop-target $(FLOP_TARGET) \
	  $(addprefix --param ,$(SYNTH_PARAMS)) \
	  $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --macro-lib ,$(MACRO_LIBS)) \
	  $(addprefix --lef ,$(SYNTH_LEFS)) $(addprefix --dont-use ,$(DONT_USE_CELLS)) \
	  $(if $(SYNTH_THREADS),--threads $(SYNTH_THREADS))

# Murphi models, each with a time limit
model: | $(BUILD)/model
	@models="$(wildcard dv/murphi/*.m)"; \
	if [ -z "$$models" ]; then echo "model: no model in dv/murphi"; exit 1; fi; \
	command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found (apt-get install rumur)"; exit 1; }; \
	status=0; \
	for model in $$models; do \
	  name=$$(basename $$model .m); \
	  echo "=== model: $$name"; \
	  log=$(BUILD)/model/$$name.log; \
	  if ! $(RUMUR) --output $(BUILD)/model/$$name.c $$model > $$log 2>&1 || \
	     ! $(CC) $(MODEL_CFLAGS) -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread >> $$log 2>&1; then \
	    echo "model: $$name does not build, see $$log"; status=1; continue; \
	  fi; \
	  start=$$(date +%s); \
	  if timeout $(MODEL_LIMIT) $(BUILD)/model/$$name > $$log.run 2>&1; then result=PASS; else \
	    code=$$?; result="FAIL (exit $$code)"; [ $$code = 124 ] && result="FAIL (over $(MODEL_LIMIT) s)"; status=1; fi; \
	  tail -n 4 $$log.run; \
	  echo "model: $$name $$result in $$(( $$(date +%s) - start )) s, log $$log.run"; \
	done; \
	exit $$status

# Formal proofs at the small size, each with a time limit. The proofs that took
# longest start first, so that none is left to run alone at the end.
FORMAL_LIMIT ?= 900
FORMAL_FIRST ?= sched_deficit sched_quantum alloc enq_records qman

formal:
	@echo "=== formal: dv/formal, $(JOBS) jobs"
	@command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }
	@$(PYTHON) dv/formal/run.py --jobs $(JOBS) --limit $(FORMAL_LIMIT) --out $(BUILD)/formal \
	  $(addprefix --first ,$(FORMAL_FIRST)) $(addprefix --only ,$(PROOFS))

# Mutation analysis of every row of the table, with the proofs of its equivalent rows
# in the same job slots. Each check of a proof has MUTANT_PROOF_LIMIT seconds.
MUTANT_PROOF_LIMIT ?= 900

mutants:
	@echo "=== mutants: every row of dv/mutants/mutants.tsv, $(JOBS) jobs"
	@$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --out $(BUILD)/mutants \
	  --proof-timeout $(MUTANT_PROOF_LIMIT) $(addprefix --id ,$(MUTANTS))

# Layout of a synthesized block (outside CI). The full top is past 40,000 cells, so
# after its own layout every unit is also laid out alone by signoff-units, and the
# target fails when any of these layouts fails.
PNR_DIR ?= $(BUILD)/pnr/$(TOP)

pnr:
	@test -f $(SYNTH_DIR)/$(TOP).v || { echo "pnr: run make synth TOP=$(TOP) first"; exit 1; }
	@echo "=== pnr: $(TOP) from $(SYNTH_DIR)/$(TOP).v"
	@status=0; \
	$(PNR) --top $(TOP) --netlist $(SYNTH_DIR)/$(TOP).v --sdc $(PNR_SDC) \
	  --config $(PNR_CONFIG) --out $(PNR_DIR) || status=1; \
	if [ "$(TOP)" = mtm_top ]; then \
	  echo "pnr: mtm_top $$([ $$status = 0 ] && echo PASS || echo FAIL), now every unit alone"; \
	  $(MAKE) --no-print-directory signoff-units || status=1; \
	fi; \
	exit $$status

# Equivalence of the synthesized netlist with the RTL (outside CI). A check
# still open after EQUIV_BUDGET seconds of wall clock fails.
EQUIV_BUDGET ?= 1800

equiv:
	@test -f $(SYNTH_DIR)/$(TOP).v || { echo "equiv: run make synth TOP=$(TOP) first"; exit 1; }
	@echo "=== equiv: $(TOP)"
	@$(EQUIV) --top $(TOP) --filelist $(SYNTH_LIST) --exclude $(MACRO_MODELS) \
	  --synth-dir $(SYNTH_DIR) --out $(SYNTH_DIR)/equiv $(addprefix --param ,$(SYNTH_PARAMS)) \
	  --budget $(EQUIV_BUDGET) $(if $(EQUIV_THREADS),--threads $(EQUIV_THREADS)) \
	  $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --macro-lib ,$(MACRO_LIBS))

# Unit by unit, because the checker does not finish the whole top in reasonable time
UNIT_MODULES = $(basename $(notdir $(filter-out rtl/mtm_top.v,$(filter rtl/mtm_%.v,\
	$(shell $(FILELIST) sources $(TOP_LIST))))))

equiv-units:
	@mkdir -p $(BUILD)/equiv; \
	status=0; \
	for unit in $(UNIT_MODULES); do \
	  log=$(BUILD)/equiv/$$unit.log; \
	  $(MAKE) synth equiv TOP=$$unit > $$log 2>&1 && result=PASS || { result=FAIL; status=1; }; \
	  echo "equiv-units: $$unit $$result, log $$log"; \
	done; \
	exit $$status

# Equivalence of the routed netlist with the RTL (outside CI). It needs the stages
# of the synthesis run whose netlist was laid out, so run it before synthesizing again.
ROUTED_NETLIST = $(PNR_DIR)/results/ihp-sg13g2/$(TOP)/base/6_final.v
ROUTED_DIR    ?= $(BUILD)/routed/$(TOP)

.PHONY: equiv-routed
equiv-routed:
	@test -f $(ROUTED_NETLIST) || { echo "equiv-routed: run make pnr TOP=$(TOP) first"; exit 1; }
	@test -d $(SYNTH_DIR)/stages || { echo "equiv-routed: no synthesis stages in $(SYNTH_DIR)"; exit 1; }
	@echo "=== equiv-routed: $(TOP) from $(ROUTED_NETLIST)"
	@rm -rf $(ROUTED_DIR) && mkdir -p $(ROUTED_DIR)
	@cp $(ROUTED_NETLIST) $(ROUTED_DIR)/$(TOP).v && cp -r $(SYNTH_DIR)/stages $(ROUTED_DIR)/
	@$(EQUIV) --top $(TOP) --filelist $(SYNTH_LIST) --exclude $(MACRO_MODELS) \
	  --synth-dir $(ROUTED_DIR) --out $(ROUTED_DIR)/equiv --reset rst_n=0 $(addprefix --param ,$(SYNTH_PARAMS)) \
	  --budget $(EQUIV_BUDGET) $(if $(EQUIV_THREADS),--threads $(EQUIV_THREADS)) \
	  $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --macro-lib ,$(MACRO_LIBS))

# Unit by unit sign-off: synthesis, layout and routed equivalence of every unit of
# the top, each alone from the one config and SDC. Each unit logs to
# build/signoff/<unit>.log and the routed figures are gathered in
# build/signoff/summary.txt.
SIGNOFF_UNITS ?= mtm_intake mtm_admit mtm_alloc mtm_enq mtm_qman mtm_sched mtm_shape \
	mtm_deq mtm_stats mtm_integ mtm_ctrl

.PHONY: signoff-units
signoff-units:
	@mkdir -p $(BUILD)/signoff; \
	summary=$(BUILD)/signoff/summary.txt; \
	echo "RTL at $$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl || echo ', modified')" > $$summary; \
	status=0; \
	for unit in $(SIGNOFF_UNITS); do \
	  log=$(BUILD)/signoff/$$unit.log; \
	  start=$$(date +%s); \
	  echo "signoff-units: $$unit started, log $$log"; \
	  result=PASS; \
	  $(MAKE) synth TOP=$$unit > $$log 2>&1 || result="FAIL (synth)"; \
	  if [ "$$result" = PASS ]; then $(MAKE) pnr TOP=$$unit >> $$log 2>&1 || result="FAIL (pnr)"; fi; \
	  routed=$(BUILD)/pnr/$$unit/results/ihp-sg13g2/$$unit/base/6_final.v; \
	  if [ "$$result" != "FAIL (synth)" ] && [ $$routed -nt $(BUILD)/synth/$$unit/$$unit.v ]; then \
	    $(MAKE) equiv-routed TOP=$$unit >> $$log 2>&1 || result="$$result FAIL (equiv-routed)"; \
	  fi; \
	  [ "$$result" = PASS ] || status=1; \
	  { echo "$$unit: $$result after $$(( $$(date +%s) - start )) s"; \
	    grep -E '^cells ' $(BUILD)/synth/$$unit/report.txt 2>/dev/null | sed 's/^/  synthesis /'; \
	    grep -E '^(cells|flip-flops|setup worst (slack|corner|start|end)|hold worst (slack|corner)|nets not routed|router DRC errors|antenna nets) ' \
	      $(BUILD)/pnr/$$unit/report.txt 2>/dev/null | sed 's/^/  layout /'; \
	    grep -E '^[[:alnum:]_-]+: (PASS|FAIL) .* after [0-9]+ s, logs in ' $$log | sed 's/^/  /'; } | tee -a $$summary; \
	done; \
	echo "signoff-units: summary in $$summary"; \
	exit $$status

# Top-level test on the synthesized netlist from unknown state (outside CI)
GATE_CASE  ?= drr_example
CELL_MODELS = $(KIT)/sg13g2_stdcell/verilog/sg13g2_udp.v $(KIT)/sg13g2_stdcell/verilog/sg13g2_stdcell.v

.PHONY: gatesim
gatesim:
	@test -f $(SYNTH_DIR)/mtm_top.v || { echo "gatesim: run make synth first"; exit 1; }
	@echo "=== gatesim: $(GATE_CASE) on $(SYNTH_DIR)/mtm_top.v"
	@$(PYTHON) dv/gate/run.py --netlist $(SYNTH_DIR)/mtm_top.v $(addprefix --cells ,$(CELL_MODELS)) \
	  --case $(GATE_CASE) --out $(BUILD)/gatesim/$(GATE_CASE)

$(BUILD)/lint $(BUILD)/model:
	@mkdir -p $@

clean:
	rm -rf $(addprefix $(BUILD)/,lint elab test coverage synth model formal mutants pnr equiv routed signoff gatesim venv)

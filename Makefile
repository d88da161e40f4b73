# Bharuch-L2 build and checks

SHELL := bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := help

TOP := bhr_l2_slice
FILELIST := rtl/bhr_l2.f
WAIVERS := rtl/lint_waivers.vlt
BUILD ?= build
JOBS ?= $(shell nproc)
TESTS ?=

# Shipped builds, by top parameters
BUILDS := default no_atomics no_predictor no_options
PARAMS_default := -GATOMICS_EN=1 -GPREDICTOR_EN=1
PARAMS_no_atomics := -GATOMICS_EN=0 -GPREDICTOR_EN=1
PARAMS_no_predictor := -GATOMICS_EN=1 -GPREDICTOR_EN=0
PARAMS_no_options := -GATOMICS_EN=0 -GPREDICTOR_EN=0

# Reduced sizes, linted once with both options
SIZES := small formal
PARAMS_small := +define+BHR_CFG_SMALL
PARAMS_formal := +define+BHR_CFG_FORMAL

# Slang waivers sit in the Verilator waiver file as "// slang -Wno-NAME reason"
SLANG_WAIVERS := $(shell sed -n 's|^// slang \(-Wno-[a-z0-9-]*\).*|\1|p' $(WAIVERS) 2>/dev/null)

need = @for tool in $(1); do command -v $$tool >/dev/null || { echo "error: $$tool is not installed"; exit 1; }; done

.PHONY: help lint test elab model coverage formal formal-slice mutants synth pnr pnr-check pnr-eq gate gate-reset gate-sys gate-fault clean filelist check-filelist

help:
	@echo "targets: lint test elab model coverage formal mutants synth synth-link pnr pnr-link gate clean filelist"

# Regenerate the shipped file list, package first
LIST_UNITS := { echo '+incdir+rtl'; echo rtl/bhr_pkg.sv; ls rtl/*.sv | grep -vx rtl/bhr_pkg.sv; }

filelist:
	$(LIST_UNITS) > $(FILELIST)

check-filelist:
	@diff <($(LIST_UNITS)) $(FILELIST) \
	  || { echo "error: $(FILELIST) is out of date, run make filelist"; exit 1; }

# Lint every build with Verilator and slang
LINT_RUNS := $(BUILDS) $(SIZES)

lint: check-filelist $(addprefix lint-verilator-,$(LINT_RUNS)) $(addprefix lint-slang-,$(LINT_RUNS))
	@echo "lint: all $(words $(LINT_RUNS)) builds clean in Verilator and slang"

lint-verilator-%:
	$(call need,verilator)
	@echo "lint: Verilator, $* build"
	verilator --lint-only -Wall --top-module $(TOP) $(PARAMS_$*) $(WAIVERS) -f $(FILELIST)

lint-slang-%:
	$(call need,slang)
	@echo "lint: slang, $* build"
	slang --quiet -Wextra -Werror $(SLANG_WAIVERS) --top $(TOP) $(PARAMS_$*) -f $(FILELIST)

# Self-checking tests in the simulator
test:
	$(call need,python3)
	python3 dv/run_tests.py --build $(BUILD)/tests --jobs $(JOBS) --tests '$(TESTS)'

# Tool commands for elab, synth, pnr and the simulator
include tools/flow.mk

elab: check-filelist $(addprefix elab-,default no_options)
	@echo "elab: no latch, loop, undriven or multiply driven net"

# Protocol models
ifneq ($(wildcard dv/murphi/model.mk),)
include dv/murphi/model.mk
else
model:
	@echo "model: not built yet (dv/murphi/model.mk is missing)"; exit 1
endif

# Line and branch coverage of the same tests in Verilator
# The other builds and sizes would each add a system model of their own, so they run in the
# simulator only
COVERAGE_EXCLUDE ?= _(no_atomics|no_predictor|no_options|small)$$

coverage:
	$(call need,python3 verilator verilator_coverage)
	python3 dv/run_tests.py --coverage 90 --build $(BUILD)/coverage --jobs $(JOBS) --tests '$(TESTS)' \
	  --exclude '$(COVERAGE_EXCLUDE)'

# Proofs, one SymbiYosys task at a time. A k-induction task runs its base case and its
# induction step as two solvers, so tasks run in turn to stay within two solvers. Each solver
# is capped at 6 GB, and a task that ends without a proof fails the target, unless it is listed
# in FORMAL_KNOWN, whose tasks are run and reported as known issues.
FORMAL_SBY := dv/formal/bhr_formal.sby
FORMAL_TASKS ?= stop_bmc home_bmc cache_bmc stop home cache_tokens cache_writer
FORMAL_KNOWN ?= stop home cache_tokens cache_writer
FORMAL_MEM := 6000000000

# Slice and link proofs, side by side under make -j
formal: formal-slice formal-link
	@echo "formal: slice and link proofs done"

include dv/d2d_formal/formal.mk

formal-slice:
	$(call need,sby yosys-smtbmc prlimit)
	@mkdir -p $(BUILD)/formal
	@known=" $$(sby --dumptasks $(FORMAL_SBY) | tr '\n' ' ') "; tasks="$(FORMAL_TASKS)"; \
	[[ -n "$$tasks" ]] || { echo "formal: no task named"; exit 1; }; \
	for task in $$tasks; do [[ $$known == *" $$task "* ]] || { echo "formal: no task $$task in $(FORMAL_SBY)"; exit 1; }; done; \
	for task in $$known; do [[ " $$tasks " == *" $$task "* ]] || echo "formal: task $$task not run (see the known issues)"; done; \
	failed=""; total_start=$$(date +%s); \
	for task in $$tasks; do \
	  echo "formal: starting $$task"; start=$$(date +%s); status=0; \
	  TMPDIR=/tmp prlimit --as=$(FORMAL_MEM) sby -f -d $(BUILD)/formal/$$task $(FORMAL_SBY) $$task \
	    > $(BUILD)/formal/$$task.log 2>&1 || status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  grep -a -h 'summary: engine\|failed assertion\|Reached cover\|Unreached cover\|DONE' $(BUILD)/formal/$$task.log \
	    | sed "s/^SBY [0-9:]* /formal: /" || true; \
	  if [[ $$status -eq 0 ]] && grep -a -q 'DONE (PASS' $(BUILD)/formal/$$task.log; then \
	    echo "formal: $$task passed in $$seconds s"; \
	  elif [[ " $(FORMAL_KNOWN) " == *" $$task "* ]]; then \
	    echo "formal: $$task failed as a known issue (status $$status) in $$seconds s, see $(BUILD)/formal/$$task.log"; \
	  else echo "formal: $$task FAILED (status $$status) in $$seconds s, see $(BUILD)/formal/$$task.log"; failed="$$failed $$task"; fi; \
	done; \
	echo "formal: $$(( $$(date +%s) - total_start )) s in all"; \
	if [[ -n "$$failed" ]]; then echo "formal: FAILED:$$failed"; exit 1; fi; \
	echo "formal: every task run passed, apart from the known issues"

# One-line faults applied to a copy of the tree
mutants:
	$(call need,python3 eqy)
	python3 dv/mutants/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

# Die-to-die link, linted and elaborated as a block of its own at full and formal sizes. The
# core is also linted alone with a 4-bit payload, as a proof harness builds it.
LINK_TOP := bhr_d2d_link
LINK_FILELIST := rtl/bhr_d2d.f
LINK_SIZES := default formal
LINK_PARAMS_default :=
LINK_PARAMS_formal := +define+BHR_CFG_FORMAL
LINK_LINT_RUNS := $(LINK_SIZES) core
LINK_TOP_default := $(LINK_TOP)
LINK_TOP_formal := $(LINK_TOP)
LINK_TOP_core := bhr_d2d_core
LINK_PARAMS_core := +define+BHR_CFG_FORMAL -GPayloadW=4

.PHONY: lint-link elab-link

lint: lint-link

lint-link: $(addprefix lint-link-verilator-,$(LINK_LINT_RUNS)) $(addprefix lint-link-slang-,$(LINK_LINT_RUNS))
	@echo "lint: link clean in Verilator and slang in $(words $(LINK_LINT_RUNS)) builds"

lint-link-verilator-%:
	$(call need,verilator)
	@echo "lint: Verilator, link, $* build"
	verilator --lint-only -Wall --top-module $(LINK_TOP_$*) $(LINK_PARAMS_$*) $(WAIVERS) -f $(LINK_FILELIST)

lint-link-slang-%:
	$(call need,slang)
	@echo "lint: slang, link, $* build"
	slang --quiet -Wextra -Werror $(SLANG_WAIVERS) --top $(LINK_TOP_$*) $(LINK_PARAMS_$*) -f $(LINK_FILELIST)

elab: elab-link

elab-link: $(addprefix elab-link-,$(LINK_SIZES))

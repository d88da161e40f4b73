# Synthesis, layout and simulation commands

comma := ,
space := $(subst ,, )
FLOW_HOME ?= /opt/orfs/flow
ASAP7 := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7)/lib/NLDM

# RAM macros that the wrappers instantiate, as port-only modules from their LEF
MACROS := $(shell grep -ohE '\bfake(ram7|regfile)_[0-9x]+\b' rtl/*.sv | sort -u)
MACRO_PORTS := $(BUILD)/macros/ports.v
MACRO_FLAGS := +define+BHR_MACROS --ours $(MACRO_PORTS) $(addprefix --blackbox ,$(MACROS))

$(MACRO_PORTS): $(foreach macro,$(MACROS),$(ASAP7)/lef/$(macro).lef)
	mkdir -p $(@D)
	awk -f tools/lef_ports.awk $^ /dev/null > $@

# Elaboration checks in gatesyn
elab-%: $(MACRO_PORTS)
	$(call need,gatesyn)
	@echo "elab: gatesyn reads the $* build"
	gatesyn lint --top $(TOP) --rules chip --no-latches $(PARAMS_$*) $(MACRO_FLAGS) -f $(FILELIST)

# Slow-corner cells, as the platform picks them, and the macros' libraries last
SLOW_LIBS := $(addprefix $(ASAP7_LIB)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)
MACRO_LIBS := $(foreach macro,$(MACROS),$(ASAP7_LIB)/$(macro).lib)
FAST_LIBS := $(subst _SS_,_FF_,$(SLOW_LIBS))
GATESYN_BASE := gatesyn $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --same-polarity --threads $(JOBS) +define+BHR_MACROS
GATESYN := $(GATESYN_BASE) --top $(TOP) --sdc syn/constraints.sdc

# Full-size synthesis, timed at the slow corner
synth:
	$(call need,gatesyn)
	mkdir -p $(BUILD)/synth
	@echo "synth: gatesyn on the full-size slice"
	$(GATESYN) --stat $(BUILD)/synth/stat.txt -o $(BUILD)/synth/$(TOP).v -f $(FILELIST) 2>&1 | tee $(BUILD)/synth/synth.log
	@grep -h 'FLOW-04[02]' $(BUILD)/synth/synth.log
	@grep -q 'FLOW-040.* is met ' $(BUILD)/synth/synth.log || { echo "synth: the clock is missed"; exit 1; }
	@grep -q '^\s*fakeram7_' $(BUILD)/synth/$(TOP).v || { echo "synth: the netlist holds no data RAM macro"; exit 1; }

# Netlist at 64 KiB, shared by the layout and the netlist simulations. Unread RAM macros are
# kept, because eqcheck pairs every box of the reference with one of the netlist.
SMALL := $(BUILD)/small
SMALL_NETLIST := $(SMALL)/$(TOP).v

$(SMALL_NETLIST): $(MACRO_PORTS) $(FILELIST) $(wildcard rtl/*.sv rtl/*.svh) syn/constraints.sdc
	$(call need,gatesyn)
	rm -rf $(SMALL)
	mkdir -p $(SMALL)
	@echo "small: gatesyn at 64 KiB"
	$(GATESYN) +define+BHR_CFG_SMALL --keep-macros --stages $(SMALL)/stages -o $(SMALL)/synth.v -f $(FILELIST) \
	  2>&1 | tee $(SMALL)/synth.log
	@grep -h 'FLOW-04[02]' $(SMALL)/synth.log
	@grep -q '^\s*fakeram7_' $(SMALL)/synth.v || { echo "small: the netlist holds no data RAM macro"; exit 1; }
	mv $(SMALL)/synth.v $@

# Layout runs: laypnr under OpenROAD-flow-scripts, the final timing and checks, then eqcheck.
# The port clock follows the built tree from the floorplan hook on, and the tree is held to
# 5 % of the period in skew.
LAYPNR := $(shell command -v laypnr)
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(2) \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(JOBS) SYNTH_NETLIST_FILES=$(2)/synth/$(3).v \
  PRE_FLOORPLAN_TCL=$(abspath tools/align_clocks.tcl) PORT_CLOCK_TCL=$(abspath tools/align_clocks.tcl) \
  CTS_ARGS='-sink_clustering_enable -repair_clock_nets -max_skew 130'
LIB_LIST := [$(subst $(space),$(comma)$(space),$(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),'$(lib)'))]

# $(call layout_check,WORK,DESIGN): final timing per corner, wiring and cell counts
define layout_check
	@echo "pnr: laypnr times the routed $(2) at both corners"
	PNR_RESULTS=$(1)/results/asap7/$(2)/base PNR_STAGE=6_final PNR_PLATFORM=$(ASAP7) \
	  PNR_SLOW_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" PNR_FAST_LIBS="$(FAST_LIBS) $(MACRO_LIBS)" \
	  laypnr -threads $(JOBS) -exit tools/pnr_timing.tcl 2>&1 | tee $(1)/signoff.log
	python3 tools/pnr_check.py $(1)/logs/asap7/$(2)/base $(1)/reports/asap7/$(2)/base $(1)/signoff.log
endef

# $(call layout_eq,WORK,DESIGN,DEFINES,FILELIST): the routed netlist against the RTL
define layout_eq
	@echo "pnr: eqcheck of the routed $(2)"
	@test -f $(1)/results/asap7/$(2)/base/6_final.v || { echo "pnr: no routed netlist of $(2)"; exit 1; }
	rm -f $(1)/eq/ref.v $(1)/eq/ref.v.boxes $(1)/eq/report.json
	gatesyn ref --top $(2) $(3) $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) \
	  $(addprefix --blackbox ,$(MACROS)) -o $(1)/eq/ref.v $(MACRO_PORTS) -f $(4)
	cp $(1)/results/asap7/$(2)/base/6_final.v $(1)/eq/routed.v
	printf '%s\n' "input_paths:" "  - ['eq/ref.v', 'eq/ref.v.boxes']" "  - ['eq/routed.v', 'eq/ref.v.boxes']" \
	  "verilog_design1_top: '$(2)'" "verilog_design2_top: '$(2)'" "liberty_files: $(LIB_LIST)" \
	  "mode: replace" "reset: {rst_ni: 0}" "reset_cycles: 2" "golden_x: free" "coarse_cells: true" "clock: ['clk_i']" "hints: ['eq/stages']" \
	  "budget_wall_s: 3600" "report_json: 'eq/report.json'" > $(1)/job.yaml
	cd $(1) && start=$$(date +%s) && status=0 && { eqcheck --config job.yaml > eq/eqcheck.log 2>&1 || status=$$?; } \
	  && tail -5 eq/eqcheck.log && echo "pnr: eqcheck of $(2) ended with status $$status in $$(( $$(date +%s) - start )) s" \
	  && test $$status -eq 0
endef

# Layout of every block: the slice whole at 64 KiB, then the link whole. Both run even when
# one fails.
PNR := $(abspath $(BUILD)/pnr)

pnr:
	$(MAKE) --no-print-directory -k pnr-slice pnr-link
	@echo "pnr: the slice and the link routed, timed at both corners and proved equal to their RTL"

pnr-slice: $(SMALL_NETLIST)
	$(call need,laypnr eqcheck)
	rm -rf $(PNR)
	mkdir -p $(PNR)/synth $(PNR)/eq
	cp $(SMALL_NETLIST) $(PNR)/synth/$(TOP).v
	cp -r $(SMALL)/stages $(PNR)/eq/stages
	@echo "pnr: laypnr under OpenROAD-flow-scripts"
	$(call ORFS,syn/config.mk,$(PNR),$(TOP)) finish 2>&1 | tee $(PNR)/flow.log
	$(MAKE) --no-print-directory -k pnr-check pnr-eq
	@echo "pnr: the slice routed, timed at both corners and proved equal to the RTL"

pnr-check:
	$(call need,laypnr)
	$(call layout_check,$(PNR),$(TOP))

pnr-eq:
	$(call need,gatesyn eqcheck)
	$(call layout_eq,$(PNR),$(TOP),+define+BHR_CFG_SMALL +define+BHR_MACROS,$(FILELIST))

# Die-to-die link, whole and at full size
.PHONY: pnr-slice synth-link pnr-link pnr-link-check pnr-link-eq
LINK_TOP ?= bhr_d2d_link
LINK_FILELIST ?= rtl/bhr_d2d.f
LINK_BUILD := $(abspath $(BUILD)/link)
LINK_NETLIST := $(LINK_BUILD)/synth/$(LINK_TOP).v

$(LINK_NETLIST): $(MACRO_PORTS) $(LINK_FILELIST) $(wildcard rtl/*.sv rtl/*.svh rtl/d2d/*.sv) syn/d2d/constraints.sdc
	$(call need,gatesyn)
	rm -rf $(LINK_BUILD)
	mkdir -p $(LINK_BUILD)/synth $(LINK_BUILD)/eq
	@echo "synth: gatesyn on the link"
	$(GATESYN_BASE) --top $(LINK_TOP) --sdc syn/d2d/constraints.sdc --keep-macros --stat $(LINK_BUILD)/synth/stat.txt \
	  --stages $(LINK_BUILD)/eq/stages -o $(LINK_BUILD)/synth/synth.v -f $(LINK_FILELIST) > $(LINK_BUILD)/synth/synth.log 2>&1
	@grep -h 'FLOW-04[02]' $(LINK_BUILD)/synth/synth.log
	mv $(LINK_BUILD)/synth/synth.v $@

synth-link: $(LINK_NETLIST)
	@grep -q 'FLOW-040.* is met ' $(LINK_BUILD)/synth/synth.log || { echo "synth: the link misses the clock"; exit 1; }
	@echo "synth: the link meets the clock by the synthesis estimate"

pnr-link: $(LINK_NETLIST)
	$(call need,laypnr eqcheck)
	rm -rf $(LINK_BUILD)/logs $(LINK_BUILD)/objects $(LINK_BUILD)/reports $(LINK_BUILD)/results
	@echo "pnr: laypnr under OpenROAD-flow-scripts on the link"
	$(call ORFS,syn/d2d/config.mk,$(LINK_BUILD),$(LINK_TOP)) finish \
	  > $(LINK_BUILD)/flow.log 2>&1 || { tail -20 $(LINK_BUILD)/flow.log; exit 1; }
	$(MAKE) --no-print-directory -k pnr-link-check pnr-link-eq
	@echo "pnr: the link routed, timed at both corners and proved equal to the RTL"

pnr-link-check:
	$(call need,laypnr)
	$(call layout_check,$(LINK_BUILD),$(LINK_TOP))

pnr-link-eq: $(MACRO_PORTS)
	$(call need,gatesyn eqcheck)
	$(call layout_eq,$(LINK_BUILD),$(LINK_TOP),+define+BHR_MACROS,$(LINK_FILELIST))

# Netlist simulations in Poppy from unknown state, with the kit's cell models
CELL_MODELS := $(sort $(wildcard $(ASAP7)/verilog/stdcell/*RVT*.v)) $(ASAP7)/verilog/stdcell/empty.v
GATE := $(BUILD)/gate
GATE_NETLIST ?= $(SMALL_NETLIST)
GATE_SIM := poppy sim --threads 1 --build-threads $(JOBS) -nospecify +define+BHR_CFG_SMALL
GATE_SYS_TEST ?= +test=smoke +watchdog=60000

gate: gate-reset gate-sys
	@echo "gate: the netlist left reset with known controls and passed the system test"

gate-reset: $(GATE_NETLIST)
	$(call need,poppy)
	mkdir -p $(GATE)
	@echo "gate: reset from unknown state, $(GATE_NETLIST)"
	$(GATE_SIM) -f dv/gate/bhr_gate_reset.f $(CELL_MODELS) $(GATE_NETLIST) --top bhr_tb_gate_reset --seed 1 \
	  2>&1 | tee $(GATE)/reset.log
	@grep -q '^TEST PASSED' $(GATE)/reset.log || { echo "gate: no TEST PASSED line"; exit 1; }

gate-sys: $(GATE_NETLIST)
	$(call need,poppy)
	mkdir -p $(GATE)
	@echo "gate: eight-slice system test $(GATE_SYS_TEST), $(GATE_NETLIST)"
	$(GATE_SIM) -f dv/gate/bhr_gate_sys.f $(CELL_MODELS) $(GATE_NETLIST) --top bhr_tb_sys --seed 1 $(GATE_SYS_TEST) \
	  2>&1 | tee $(GATE)/sys.log
	@grep -q '^TEST PASSED' $(GATE)/sys.log || { echo "gate: no TEST PASSED line"; exit 1; }

# Planted fault on a copy: the front end's registers lose their reset, and the check must fail
gate-fault: $(GATE_NETLIST)
	$(call need,poppy)
	mkdir -p $(GATE)/fault
	python3 dv/gate/unreset_copy.py $(GATE_NETLIST) u_frontend $(GATE)/fault/netlist.v
	@echo "gate: reset check on the faulty copy, which must fail"
	! $(GATE_SIM) -f dv/gate/bhr_gate_reset.f $(CELL_MODELS) $(GATE)/fault/netlist.v --top bhr_tb_gate_reset \
	  --seed 1 > $(GATE)/fault/reset.log 2>&1
	@grep -q 'with an unknown control output' $(GATE)/fault/reset.log && grep -q '^TEST FAILED' $(GATE)/fault/reset.log \
	  || { echo "gate: the faulty copy did not fail on unknown controls"; exit 1; }
	@grep 'cycles checked' $(GATE)/fault/reset.log
	@echo "gate: the reset check caught the planted fault"


# Elaboration check of the die-to-die link
elab-link-%: $(MACRO_PORTS)
	$(call need,gatesyn)
	@echo "elab: gatesyn reads the link, $* size"
	gatesyn lint --top $(LINK_TOP) --rules chip --no-latches $(LINK_PARAMS_$*) $(MACRO_FLAGS) -f $(LINK_FILELIST)

# Worst paths of the die-to-die link at the slow corner
timing-link: $(MACRO_PORTS)
	$(call need,gatesyn)
	mkdir -p $(LINK_BUILD)/timing
	@echo "timing: gatesyn reports the link's worst paths"
	LINK_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" LINK_SDC=syn/d2d/constraints.sdc LINK_FILELIST=$(LINK_FILELIST) \
	  LINK_TOP=$(LINK_TOP) LINK_THREADS=$(JOBS) gatesyn tools/d2d_timing.tcl 2>&1 | tee $(LINK_BUILD)/timing/timing.log

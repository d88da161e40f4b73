# Synthesis, layout and simulation commands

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

# Synthesis, layout and simulation commands

ASAP7 := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7)/lib/NLDM

# RAM macros stay black boxes, declared by their simulation models
MACRO_DEFINES := +define+BHR_MACROS
MACRO_MODELS ?= $(wildcard rtl/macros/*.sv dv/macros/*.sv)
MACRO_NAMES = $(shell sed -n 's/^\s*module\s\+\(fake\(ram7\|regfile\)_[0-9x]*\).*/\1/p' $(MACRO_MODELS) /dev/null)
MACRO_FLAGS = $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACRO_NAMES))

# Elaboration checks in gatesyn
elab-%:
	$(call need,gatesyn)
	@echo "elab: gatesyn reads the $* build"
	gatesyn lint --top $(TOP) --rules chip --no-latches $(PARAMS_$*) $(MACRO_DEFINES) $(MACRO_FLAGS) -f $(FILELIST)

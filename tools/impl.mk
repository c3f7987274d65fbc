# Synthesis, layout and equivalence of the engine with the licensed tools.
# Called from the Makefile as: make -f tools/impl.mk synth|pnr BUILD=<absolute folder> [DESIGN=<module>]

DESIGN      ?= kv_eis
BUILD       ?= $(CURDIR)/build
PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
LIB_DIR      = $(PLATFORM_DIR)/lib/NLDM
CELL_LIBS    = $(wildcard $(foreach g,SEQ INVBUF SIMPLE AO OA,$(LIB_DIR)/asap7sc7p5t_$(g)_RVT_SS_nldm_*.lib*))
MACRO_LIBS   = $(foreach m,fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
                 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64,$(LIB_DIR)/$(m).lib)
SYN_DIR      = $(BUILD)/synth/$(DESIGN)
NETLIST      = $(SYN_DIR)/$(DESIGN).v

.PHONY: synth pnr

synth: $(NETLIST)

$(NETLIST): $(shell cat rtl/kv_eis.f syn/macros.f) syn/constraints.sdc
	mkdir -p $(SYN_DIR)
	gatesyn --top $(DESIGN) $(foreach l,$(CELL_LIBS) $(MACRO_LIBS),--lib $(l)) \
	  --sdc syn/constraints.sdc --same-polarity --threads $(shell nproc) \
	  --stages $(SYN_DIR)/stages -D KV_MACROS -f rtl/kv_eis.f -f syn/macros.f \
	  -o $@ 2>&1 | tee $(SYN_DIR)/synth.log
	grep -E "FLOW-04[0-6]" $(SYN_DIR)/synth.log

pnr: $(NETLIST)
	mkdir -p $(BUILD)/pnr/$(DESIGN)
	cd $(BUILD)/pnr/$(DESIGN) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk PROJECT_DIR=$(CURDIR) DESIGN_NAME=$(DESIGN) \
	  NETLIST=$(NETLIST) OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(shell nproc)

# Synthesis and layout of the engine with the team's tools.
# Called from the Makefile as: make -f tools/impl.mk synth|pnr BUILD=<absolute folder> [DESIGN=<module>]

SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -ec
.DELETE_ON_ERROR:

DESIGN      ?= kv_eis
BUILD       ?= $(CURDIR)/build
THREADS     ?= $(shell nproc)
RTL_LISTS   ?= rtl/kv_eis.f syn/macros.f
SDC         ?= syn/constraints.sdc
PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
LIB_DIR      = $(PLATFORM_DIR)/lib/NLDM

# Slow corner, RVT. The cells come first because the first library sets the time unit.
CELL_LIBS    = $(foreach g,SEQ_RVT_SS_nldm_220123.lib INVBUF_RVT_SS_nldm_220122.lib.gz \
                 SIMPLE_RVT_SS_nldm_211120.lib.gz AO_RVT_SS_nldm_211120.lib.gz \
                 OA_RVT_SS_nldm_211120.lib.gz,$(LIB_DIR)/asap7sc7p5t_$(g))
MACRO_NAMES  = fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
               fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
MACRO_LIBS   = $(foreach m,$(MACRO_NAMES),$(LIB_DIR)/$(m).lib)
# The platform's DONT_USE_CELLS, so that layout repair and synthesis draw on the same cells.
DONT_USE     = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_DIR      = $(BUILD)/synth/$(DESIGN)
NETLIST      = $(SYN_DIR)/$(DESIGN).v
SYN_SOURCES  = $(shell cat $(RTL_LISTS) | sed -e 's://.*::' -e 's:#.*::')

.PHONY: synth pnr

# The run fails where the clock is out of reach (FLOW-042) or missed, after the reports are written.
synth: $(NETLIST)
	python3 tools/synth_report.py $(SYN_DIR) --top $(DESIGN) > /dev/null
	grep -E "FLOW-04[0-6]" $(SYN_DIR)/synth.log | tee $(SYN_DIR)/timing.txt
	! grep -qE "FLOW-042|clock of [0-9]+ ps is missed" $(SYN_DIR)/timing.txt

# The netlist is kept where the estimate misses the clock, so that layout can still be run
# and timed after repair.
$(NETLIST): $(SYN_SOURCES) $(RTL_LISTS) $(SDC) tools/synth.tcl
	rm -rf $(SYN_DIR)
	mkdir -p $(SYN_DIR)
	gatesyn tools/synth.tcl $(DESIGN) $(SYN_DIR) $(SDC) \
	  "$(CELL_LIBS) $(MACRO_LIBS)" "$(RTL_LISTS)" "KV_MACROS" "$(DONT_USE)" $(THREADS) \
	  2>&1 | tee $(SYN_DIR)/synth.log

# LAYOUT
# The flow takes the synthesized netlist as it is: it is copied to the flow's synthesis results
# and make is told with -o that both files are up to date, or it would synthesize again.
PNR_DIR      = $(BUILD)/pnr/$(DESIGN)
PNR_RESULTS  = $(PNR_DIR)/results/asap7/$(DESIGN)/base
PNR_CORES   ?= 3
FLOW_ARGS    = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) \
               PROJECT_DIR=$(CURDIR) DESIGN_NAME=$(DESIGN) NETLIST=$(NETLIST) \
               OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) \
               -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

pnr: $(NETLIST)
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_RESULTS)
	cp $(NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	start=$$(date +%s); \
	  (cd $(PNR_DIR) && $(MAKE) $(FLOW_ARGS) finish) > $(PNR_DIR)/flow.log 2>&1 || status=$$?; \
	  echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/wall_s.txt; \
	  tail -20 $(PNR_DIR)/flow.log; exit $${status:-0}
	python3 scripts/pnr_report.py $(PNR_DIR) --equivalence $(BUILD)/eq | tee $(PNR_DIR)/summary.tsv

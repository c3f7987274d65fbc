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
# It also fails on a read that can pass the end of an array (SV-276), which synthesis only warns
# of: such a read gives x in simulation and any value in the netlist.
synth: $(NETLIST)
	python3 tools/synth_report.py $(SYN_DIR) --top $(DESIGN) > /dev/null
	grep -E "FLOW-04[0-6]" $(SYN_DIR)/synth.log | tee $(SYN_DIR)/timing.txt
	! grep -qE "FLOW-042|clock of [0-9]+ ps is missed" $(SYN_DIR)/timing.txt
	! grep -F "[SV-276]" $(SYN_DIR)/synth.log

# The netlist is kept where the estimate misses the clock, so that layout can still be run
# and timed after repair.
$(NETLIST): $(SYN_SOURCES) $(RTL_LISTS) $(SDC) tools/synth.tcl
	rm -rf $(SYN_DIR)
	mkdir -p $(SYN_DIR)
	gatesyn tools/synth.tcl $(DESIGN) $(SYN_DIR) $(SDC) \
	  "$(CELL_LIBS) $(MACRO_LIBS)" "$(RTL_LISTS)" "KV_MACROS" "$(DONT_USE)" $(THREADS) \
	  2>&1 | tee $(SYN_DIR)/synth.log
	$(call WRITE_REF,$(SYN_DIR)/ref)

# Reference of the equivalence check. It is written with the netlist, from the same sources,
# so that a later change of the RTL cannot meet a netlist made before it.
WRITE_REF    = mkdir -p $(1) && gatesyn ref --top $(DESIGN) $(addprefix --lib ,$(CELL_LIBS) $(MACRO_LIBS)) \
               -D KV_MACROS --findings $(1)/findings.txt -o $(1)/ref.v $(addprefix -f ,$(RTL_LISTS)) \
               > $(1)/ref.log 2>&1

# LAYOUT
# A new layout removes the equivalence result of the last one.
# Port delays are on a virtual clock, which laypnr aligns with the clock tree from the
# floorplan on (pnr_align_clocks.tcl). The flow takes the synthesized netlist as it is: it is
# copied to the flow's synthesis results, and make is told with -o that both files are up to
# date, or it would synthesize again.
PNR_DIR      = $(BUILD)/pnr/$(DESIGN)
PNR_RESULTS  = $(PNR_DIR)/results/asap7/$(DESIGN)/base
PNR_CORES   ?= 3
# laypnr's macro placer narrows the halo of config.mk where macros crowd, and placed a pin edge
# 0.3 um from the next macro. -use_full_halo keeps the whole halo on every side, and
# -keep_gaps stops the run rather than narrow it.
CONFIG_VALUE = $(shell sed -n 's/^export $(1) *= *//p' syn/config.mk)
MACRO_HALO   = $(call CONFIG_VALUE,MACRO_PLACE_HALO)
MACRO_ARGS   = -halo_width $(word 1,$(MACRO_HALO)) -halo_height $(word 2,$(MACRO_HALO)) \
               -use_full_halo -keep_gaps -target_util $(call CONFIG_VALUE,PLACE_DENSITY)
FLOW_ARGS    = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) \
               PROJECT_DIR=$(CURDIR) DESIGN_NAME=$(DESIGN) NETLIST=$(NETLIST) \
               OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) \
               POST_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_align_clocks.tcl \
               POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr_routed_repair.tcl \
               ROUTED_HOLD_MARGIN=$(call CONFIG_VALUE,HOLD_SLACK_MARGIN) \
               RTLMP_ARGS="$(MACRO_ARGS)" \
               -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

pnr: $(NETLIST)
	rm -rf $(PNR_DIR) $(EQ_DIR)
	mkdir -p $(PNR_RESULTS)
	cp $(NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	start=$$(date +%s); \
	  (cd $(PNR_DIR) && $(MAKE) $(FLOW_ARGS) finish) > $(PNR_DIR)/flow.log 2>&1 || status=$$?; \
	  echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/wall_s.txt; \
	  tail -20 $(PNR_DIR)/flow.log; exit $${status:-0}
	python3 scripts/pnr_report.py $(PNR_DIR) --equivalence $(BUILD)/eq | tee $(PNR_DIR)/summary.tsv

# EQUIVALENCE
# The checker refuses inputs in its working folder, so they sit one folder below it. Registers
# are matched freely under mode replace by default. EQ_REGISTERS=paired asks for one-to-one
# pairs, which did not finish in ten minutes on the synthesized kv_imu_ingress, where the free
# match took under two.
# Every x of the reference is a free value that the netlist must match, whatever it holds.
# The budget is wall time, which grows with the load of the machine (kv_smoother took 446 s of
# wall time for 119 s of CPU time beside other jobs), so EQ_WALL_S allows an hour.
# assumptions.txt records how registers and the x of the reference were treated.
EQ_DIR       = $(BUILD)/eq/$(DESIGN)
EQ_THREADS  ?= 3
EQ_WALL_S   ?= 3600
EQ_REGISTERS ?= free
EQ_CLAIM     = $(if $(filter paired,$(EQ_REGISTERS)),registers: paired,mode: replace)
comma       := ,
space       := $(subst x,,x x)
EQ_LIBS      = $(subst $(space),$(comma)$(space),$(foreach l,$(CELL_LIBS) $(MACRO_LIBS),'$(l)'))

define EQ_JOB
{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(DESIGN)'"; \
  echo "verilog_design2_top: '$(DESIGN)'"; \
  echo "liberty_files: [$(EQ_LIBS)]"; \
  echo "$(EQ_CLAIM)"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['i_clk']"; \
  echo "hints: ['in/stages']"; \
  echo "threads: $(EQ_THREADS)"; \
  echo "budget_wall_s: $(EQ_WALL_S)"; \
  echo "report_json: 'report.json'"; \
  echo "log_file: 'eqcheck.log'"; } > $(EQ_DIR)/job.yaml
endef

.PHONY: equiv
equiv:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "no routed netlist of $(DESIGN); run make pnr DESIGN=$(DESIGN) first"; exit 1; }
	rm -rf $(EQ_DIR)
	mkdir -p $(EQ_DIR)/in
	test -f $(SYN_DIR)/ref/ref.v || { $(call WRITE_REF,$(SYN_DIR)/ref); }
	cp $(SYN_DIR)/ref/ref.v $(SYN_DIR)/ref/ref.v.boxes $(SYN_DIR)/ref/findings.txt $(EQ_DIR)/in/
	cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/in/net.v
	cp -r $(SYN_DIR)/stages $(EQ_DIR)/in/stages
	$(call EQ_JOB)
	cd $(EQ_DIR) && { eqcheck --config job.yaml > run.log 2>&1 || status=$$?; \
	  echo "exit $${status:-0}" > result.txt; \
	  echo "registers $(EQ_REGISTERS) golden_x free" > assumptions.txt; \
	  grep -h "Verdict" run.log || tail -5 run.log; cat assumptions.txt; \
	  exit $${status:-0}; }

# GATE-LEVEL TEST
# The whole-engine netlist runs the tests of dv/gate from unknown state with the platform's cell
# models and the macro models. Its top is renamed so that dv/gate can stand in for kv_eis. The
# testbench is the gate-level build of dv/gate/tb.f, which observes the ports only.
GATE_DIR     = $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/synth/kv_eis/kv_eis.v
GATE_THREADS ?= 2
CELL_MODELS  = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
RTL_PACKAGES = $(filter %_pkg.sv,$(shell sed -e 's://.*::' rtl/kv_eis.f))
TB_SOURCES   = $(filter-out -f rtl/kv_eis.f dv/top/kv_props.sv,$(shell sed -e 's://.*::' dv/gate/tb.f))
GATE_TIMEOUT ?= 10800

.PHONY: gate
gate:
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST); run make synth or give GATE_NETLIST"; exit 1; }
	rm -rf $(GATE_DIR)/gate $(GATE_DIR)/logs
	mkdir -p $(GATE_DIR)/gate $(GATE_DIR)/logs
	sed -e 's/^module kv_eis(/module kv_eis_netlist(/' $(GATE_NETLIST) > $(GATE_DIR)/kv_eis_netlist.v
	grep -q "^module kv_eis_netlist(" $(GATE_DIR)/kv_eis_netlist.v
	{ echo "-nospecify"; echo "--threads $(GATE_THREADS)"; \
	  echo "+progress=$(GATE_DIR)/logs/progress.txt"; echo "+wall_file=$(GATE_DIR)/wall.txt"; \
	  echo "$(GATE_DIR)/kv_eis_netlist.v"; \
	  for f in $(CELL_MODELS) $(PLATFORM_DIR)/verilog/stdcell/empty.v; do echo "-v $$f"; done; \
	  for f in $(filter syn/models/%,$(shell cat syn/macro_models.f)); do echo "$$f"; done; \
	  for f in $(RTL_PACKAGES) $(TB_SOURCES) dv/gate/kv_gate_xcheck.sv dv/gate/kv_eis_gate.sv; do echo "$$f"; done; \
	} > $(GATE_DIR)/gate/tb.f
	cp dv/gate/tests.list $(GATE_DIR)/gate/tests.list
	python3 tools/run_tests.py --build $(GATE_DIR) --jobs 1 --timeout $(GATE_TIMEOUT) $(GATE_DIR)/gate/tests.list

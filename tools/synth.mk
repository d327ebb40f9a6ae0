# Synthesis, layout and equivalence bindings

ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
SYNTH_THREADS ?= 4
# The layout shares the machine, so it takes fewer cores than synthesis
PNR_CORES ?= 3
SYNTH_EFFORT ?= high
SYNTH_DIR := $(BUILD)/synth
PNR_DIR := $(BUILD)/pnr
EQ_DIR := $(BUILD)/eq

# Slow-corner RVT cells first, macros last, so that times stay in picoseconds
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_,\
  INVBUF_RVT_SS_nldm_220122.lib.gz AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib)
SYNTH_MACROS = fakeram7_256x256 fakeram_256x64 fakeregfile_64x64
SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)
SYNTH_LEFS = $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach macro,$(SYNTH_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)

# Keep to the cells that the layout flow may use
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# A unit with stream ports is built through its flat shell in syn/units
UNIT ?= sng_ingress_parser
SYNTH_UNIT_LIST ?= rtl/sng_rtl.f
SYNTH_TOP_LIST ?= rtl/sng_default.f
unit_shell = $(wildcard syn/units/$(1)_flat.sv)
unit_top = $(if $(call unit_shell,$(1)),$(1)_flat,$(1))

# $(1) top, $(2) sources and file lists, $(3) output folder
synth_build = \
  mkdir -p $(3) && \
  SYNTH_TOP=$(1) SYNTH_SOURCES="$(2)" SYNTH_OUT=$(3) SYNTH_SDC=syn/sng_top.sdc \
  SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
  SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EFFORT=$(SYNTH_EFFORT) gatesyn tools/synth.tcl > $(3)/synth.log 2>&1 || \
  { tail -n 30 $(3)/synth.log; exit 1; }
synth_run = echo "synth: $(1), log in $(3)/synth.log"; $(call synth_build,$(1),$(2),$(3)); \
  python3 tools/synth_summary.py $(3)
synth_unit = $(call synth_run,$(call unit_top,$(1)),$(2) $(call unit_shell,$(1)),$(SYNTH_DIR)/$(1))

# A unit laid out at a reduced size takes its parameters from its own file list in syn/units
unit_layout_list = $(or $(wildcard syn/units/$(1).f),$(SYNTH_UNIT_LIST))

# Layout of one unit in the stock flow, with the router in place of openroad. A unit that misses in synthesis is
# still laid out, to measure it. The flow runs on one make job, because under make -j it asks for a floorplan file
# before the step that writes it, and its own steps take NUM_CORES.
pnr_flow = echo "pnr: $(1), flow log in $(PNR_DIR)/$(1).log"; mkdir -p $(PNR_DIR); \
  $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk UNIT=$(1) WORK_HOME=$(PNR_DIR)/$(1) \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(PNR_CORES) finish > $(PNR_DIR)/$(1).log 2>&1 || \
  { tail -n 30 $(PNR_DIR)/$(1).log; exit 1; }; \
  python3 syn/pnr_summary.py $(PNR_DIR)/$(1)

# Setup and hold slack of a routed unit at each corner, from its final database and parasitics
pnr_corners = echo "pnr-corners: $(1), log in $(PNR_DIR)/$(1)/logs/asap7/$(1)/base/corner_slacks.log"; \
  rm -f $(PNR_DIR)/$(1)/reports/asap7/$(1)/base/corner_slacks.txt; \
  $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk UNIT=$(1) WORK_HOME=$(PNR_DIR)/$(1) \
  OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=1 RUN_SCRIPT=$(ROOT)/syn/corner_slacks.tcl \
  RUN_LOG_NAME_STEM=corner_slacks run > /dev/null 2>&1 || \
  { tail -n 20 $(PNR_DIR)/$(1)/logs/asap7/$(1)/base/corner_slacks.log; exit 1; }; \
  sed 's/^/pnr-corners: /' $(PNR_DIR)/$(1)/reports/asap7/$(1)/base/corner_slacks.txt
pnr_unit = { $(call synth_unit,$(1),$(call unit_layout_list,$(1))) || echo "pnr: $(1) misses in synthesis"; } && ( $(call pnr_flow,$(1)) )

# Equivalence of the routed netlist with the RTL. The checker refuses inputs in its working folder and paths
# through links, so the inputs are copied one folder below a real folder. An x in the reference may take
# any value where the reference findings name one.
EQ_WALL_S ?= 1800
eq_libs = $(subst $(eval) ,$(comma) ,$(foreach lib,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS),'$(lib)'))
comma := ,
eq_unit = top=$(call unit_top,$(1)); work=$$(realpath -m $(EQ_DIR)/$(1)); ref=$(SYNTH_DIR)/$(1)/ref; \
  echo "eq: $(1), routed netlist against the RTL, log in $$work/eq.log"; \
  rm -rf $$work && mkdir -p $$work/in && \
  cp $$ref/$$top.ref.v $$work/in/ref.v && cp $$ref/$$top.ref.v.boxes $$work/in/ref.v.boxes && \
  cp $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v $$work/in/net.v && \
  cp -r $(SYNTH_DIR)/$(1)/stages $$work/in/stages && \
  golden_x=free; if grep -qE '^(x|z|undriven|full_case|parallel_case) ' $$ref/findings.txt; then golden_x=dont_care; fi; \
  $(call eq_check,eq,$(1))

# Write the job file of the checker and run it, in the folder $$work that holds in/ref.v, in/net.v and in/stages.
# golden_x follows the reference findings, and EQ_GOLDEN_X=free refuses the latitude that an x of the reference
# would otherwise give.
# $(1) label, $(2) unit
EQ_GOLDEN_X ?=
eq_check = $(if $(EQ_GOLDEN_X),golden_x=$(EQ_GOLDEN_X);) \
  printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']" \
    "verilog_design1_top: '$$top'" "verilog_design2_top: '$$top'" "liberty_files: [$(eq_libs)]" \
    "mode: replace" "golden_x: $$golden_x" "coarse_cells: true" "clock: ['clk']" "hints: ['in/stages']" \
    "threads: $(SYNTH_THREADS)" "budget_wall_s: $(EQ_WALL_S)" "report_json: 'report.json'" > $$work/job.yaml && \
  if (cd $$work && eqcheck --config job.yaml > eq.log 2>&1); then echo "$(1): $(2) PASS (golden_x $$golden_x)"; \
  else echo "$(1): $(2) FAIL (exit $$?, golden_x $$golden_x)"; tail -n 5 $$work/eq.log; exit 1; fi

# Equivalence of the netlist of one synthesis run with the reference of another run of the same unit, for example
# the netlist of the RTL before a change against the reference of the RTL after it. EQ_NET_DIR and EQ_REF_DIR are
# synthesis folders of make synth-unit, and the netlist's own stages guide the search. Where the change moved logic
# into new child instances of EQ_RENAME_SCOPE (u_scrubber), the netlist and its stages are first renamed after the
# netlist of EQ_REF_DIR, so that the checker can pair the registers by name. The rename only moves names and never joins two nets.
EQ_RENAME_SCOPE ?=
EQ_NET_DIR ?= $(SYNTH_DIR)/$(UNIT)
EQ_REF_DIR ?= $(SYNTH_DIR)/$(UNIT)
EQ_RUN_DIR ?= $(EQ_DIR)/$(UNIT)-runs
eq_runs = top=$(call unit_top,$(1)); work=$$(realpath -m $(4)); \
  echo "eq: $(1), netlist of $(2) against the reference of $(3), log in $$work/eq.log"; \
  rm -rf $$work && mkdir -p $$work/in && \
  cp $(3)/ref/$$top.ref.v $$work/in/ref.v && cp $(3)/ref/$$top.ref.v.boxes $$work/in/ref.v.boxes && \
  cp $(2)/$$top.v $$work/in/net.v && cp -r $(2)/stages $$work/in/stages && \
  golden_x=free; if grep -qE '^(x|z|undriven|full_case|parallel_case) ' $(3)/ref/findings.txt; then golden_x=dont_care; fi; \
  $(call eq_check,eq,$(1))

# Equivalence of a unit's RTL at an older commit (EQ_OLD) with the RTL of the working tree, for a change that
# keeps the unit's ports. The old RTL is synthesized as the unit and its netlist is proved against a reference of
# the new RTL. EQ_LIST names the file list of both sides, so rtl/sng_lean.f proves the lean build.
# A register that moved in the hierarchy keeps its old name in the old netlist, and the checker pairs registers by
# name. EQ_RENAME names a file of old and new names, which renames them in the old netlist and its stages. The names
# only guide the search, so a wrong pair can slow the proof but cannot make it pass.
EQ_OLD ?= HEAD
EQ_LIST ?= $(SYNTH_UNIT_LIST)
EQ_RENAME ?=
eq_rtl = top=$(call unit_top,$(1)); work=$$(realpath -m $(EQ_DIR)/$(1)_rtl_$(basename $(notdir $(EQ_LIST)))); \
  echo "eq-rtl: $(1), RTL of $(EQ_OLD) against the working tree ($(EQ_LIST)), log in $$work/eq.log"; \
  rm -rf $$work && mkdir -p $$work/old $$work/in && \
  git archive $(EQ_OLD) rtl syn/units | tar -x -C $$work/old && \
  ( cd $$work/old && SYNTH_TOP=$$top SYNTH_SOURCES="$(EQ_LIST) $(call unit_shell,$(1))" SYNTH_OUT=$$work/synth \
    SYNTH_SDC=$(ROOT)/syn/sng_top.sdc SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" \
    SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_EFFORT=$(SYNTH_EFFORT) \
    gatesyn $(ROOT)/tools/synth.tcl > $$work/synth.log 2>&1 ) || \
    { echo "eq-rtl: $(1) FAIL, synthesis of $(EQ_OLD)"; tail -n 30 $$work/synth.log; exit 1; }; \
  cd $(ROOT) && gatesyn ref --top $$top $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) -o $$work/in/ref.v \
    --findings $$work/findings.txt -f $(EQ_LIST) $(call unit_shell,$(1)) > $$work/ref.log 2>&1 || \
    { echo "eq-rtl: $(1) FAIL, reference of the working tree"; tail -n 30 $$work/ref.log; exit 1; }; \
  cp $$work/synth/$$top.v $$work/in/net.v && cp -r $$work/synth/stages $$work/in/stages && \
  $(if $(EQ_RENAME),python3 tools/eq_rename.py $(EQ_RENAME) $$work/in/net.v $$work/in/stages/* > $$work/rename.log &&) \
  golden_x=free; if grep -qE '^(x|z|undriven|full_case|parallel_case) ' $$work/findings.txt; then golden_x=dont_care; fi; \
  $(call eq_check,eq-rtl,$(1))

PNR_UNITS ?= sng_ingress_parser sng_ab_tracker sng_frame_ctl sng_symbol_lookup sng_leg_state sng_fanout sng_xbar \
  sng_accum_bank sng_resolver sng_scrubber sng_nav_pub sng_regs

.PHONY: synth synth-unit pnr pnr-unit pnr-corners eq-unit eq-runs eq-rtl gate-reset $(addprefix pnr-status-,$(PNR_UNITS))

synth:
	@$(call synth_run,sng_top,$(SYNTH_TOP_LIST),$(SYNTH_DIR)/sng_top)

synth-unit:
	@$(call synth_unit,$(UNIT),$(SYNTH_UNIT_LIST))

pnr-unit:
	@$(call pnr_unit,$(UNIT))

eq-unit:
	@$(call eq_unit,$(UNIT))

pnr-corners:
	@$(call pnr_corners,$(UNIT))

eq-runs:
	@$(if $(EQ_RENAME_SCOPE),python3 tools/eq_rename_scope.py $(EQ_NET_DIR) $(EQ_REF_DIR) $(EQ_RUN_DIR)-renamed \
	  --top $(call unit_top,$(UNIT)) --scope $(EQ_RENAME_SCOPE) || exit 1;) \
	  $(call eq_runs,$(UNIT),$(if $(EQ_RENAME_SCOPE),$(EQ_RUN_DIR)-renamed,$(EQ_NET_DIR)),$(EQ_REF_DIR),$(EQ_RUN_DIR))

eq-rtl:
	@$(call eq_rtl,$(UNIT))

# Lay out and prove every unit, and fail at the end if one failed. Each unit is a target of its own, so that
# make -j2 pnr lays out two units at a time.
PNR_STATUS_DIR = $(PNR_DIR)/status

pnr: $(addprefix pnr-status-,$(PNR_UNITS))
	@failed=""; for unit in $(PNR_UNITS); do \
	  grep -qx PASS $(PNR_STATUS_DIR)/$$unit 2>/dev/null || failed="$$failed $$unit"; done; \
	if [ -n "$$failed" ]; then echo "pnr: FAIL:$$failed"; exit 1; fi; echo "pnr: PASS"

$(addprefix pnr-status-,$(PNR_UNITS)): pnr-status-%:
	@mkdir -p $(PNR_STATUS_DIR) && rm -f $(PNR_STATUS_DIR)/$*
	@if ( $(call pnr_unit,$*) ) && ( $(call eq_unit,$*) ); then echo PASS > $(PNR_STATUS_DIR)/$*; \
	else echo FAIL > $(PNR_STATUS_DIR)/$*; fi

# Gate-level runs on a synthesized netlist, with the kit's cell models and the macro models of dv/models. The
# full design is the default; GATE_UNIT=sng_fanout runs the reset check on the fan-out engine's netlist instead.
GATE_UNIT ?= sng_top
GATE_NETLIST = $(SYNTH_DIR)/$(GATE_UNIT)/$(call unit_top,$(GATE_UNIT)).v
GATE_TB = $(if $(filter sng_top,$(GATE_UNIT)),sng_gate_top_tb,sng_gate_reset_tb)
GATE_TB_SOURCES = $(if $(filter sng_top,$(GATE_UNIT)),rtl/sng_pkg.sv dv/gate/sng_gate_top_tb.sv,dv/gate/sng_gate_reset_tb.sv)
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_MODELS = $(ASAP7_CELL_MODELS) $(addprefix $(ROOT)/,$(wildcard dv/models/*.sv))

.PHONY: gate-netlist gate-top gate-top-rtl

gate-netlist:
	@test -s $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST), run make synth first"; exit 1; }

# Reset from an unknown state: every control output must be known at the end of reset and after it
gate-reset: gate-netlist
	@echo "gate-reset: $(GATE_UNIT) netlist, log in $(BUILD)/gate/$(GATE_UNIT)/sim.log"
	@mkdir -p $(BUILD)/gate/$(GATE_UNIT)
	@cd $(BUILD)/gate/$(GATE_UNIT) && poppy sim -nospecify --timescale 1ns/1ps --top $(GATE_TB) \
	  $(GATE_MODELS) $(GATE_NETLIST) $(addprefix $(ROOT)/,$(GATE_TB_SOURCES)) > sim.log 2>&1 || \
	  { tail -n 20 sim.log; echo "gate-reset: FAIL"; exit 1; }
	@grep "gate reset" $(BUILD)/gate/$(GATE_UNIT)/sim.log
	@grep -q "gate reset: PASS" $(BUILD)/gate/$(GATE_UNIT)/sim.log || { echo "gate-reset: FAIL"; exit 1; }

# One test of the quick top-level set on the full netlist. The simulator runs without the VPI, which slows a
# netlist of this size about a hundredfold, and the bench takes its commands from dv/gate/pipe_bench.py over two
# pipes. gate-top-rtl runs the same test through the same bench on the RTL, in seconds.
GATE_TEST ?= LatencyTest
GATE_TOP_WALL_S ?= 2400
GATE_PIPE_TB = $(ROOT)/rtl/sng_pkg.sv $(ROOT)/dv/gate/sng_gate_pipe_tb.sv
gate_pipe = python3 dv/gate/pipe_bench.py --test $(GATE_TEST) --folder $(1) --wall $(GATE_TOP_WALL_S) -- \
  poppy sim $(2) --timescale 1ns/1ps --top sng_gate_pipe_tb

gate-top: GATE_UNIT = sng_top
gate-top: gate-netlist
	@echo "gate-top: $(GATE_TEST) on the netlist $(GATE_NETLIST), log in $(BUILD)/gate/top/sim.log"
	@$(call gate_pipe,$(BUILD)/gate/top,-nospecify) $(GATE_MODELS) $(GATE_NETLIST) $(GATE_PIPE_TB)

gate-top-rtl:
	@echo "gate-top-rtl: $(GATE_TEST) on the RTL, log in $(BUILD)/gate/top_rtl/sim.log"
	@$(call gate_pipe,$(BUILD)/gate/top_rtl,) $(addprefix $(ROOT)/,$(shell cat rtl/sng_rtl.f) \
	  $(sort $(wildcard rtl/assert/*.sv))) $(ROOT)/dv/gate/sng_gate_pipe_tb.sv

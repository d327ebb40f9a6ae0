# Tool bindings for the project Makefile

# Simulator running cocotb benches through its VPI
SNG_SIM_RUN ?= poppy sim --timescale 1ns/1ps -vpi $(shell cocotb-config --lib-name-path vpi icarus)
SNG_SIM_TOP_OPT ?= --top
export SNG_SIM_RUN
export SNG_SIM_TOP_OPT

# Synthesis lint: refuse latches, combinational loops, undriven and multiply driven nets. The memory
# macros are read from their simulation models and kept as black boxes.
# $(1) top, $(2) file list, $(3) log
ELAB_MACROS = fakeram7_256x256 fakeram_256x64 fakeregfile_64x64
elab_cmd = gatesyn lint --top $(1) --rules chip --no-latches -f $(2) \
  $(foreach macro,$(ELAB_MACROS),--blackbox $(macro) dv/models/$(macro).sv) > $(3) 2>&1

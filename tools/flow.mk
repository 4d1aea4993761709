# Commands of the simulator of record and of synthesis, for the Makefile

# Simulator of record. It compiles and runs in one call, so there is no
# separate compile step; the compiled image is kept in the build's folder.
# The test runner fills in the fields in braces.
DMN_SIM_COMPILE :=
DMN_SIM_RUN := poppy sim --cache {build}/cache -f {filelist} --top {top} --seed {seed} {plusargs}
DMN_SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {top}
# Added to the runs of the idle tests, whose dump must hold the arrays too
DMN_SIM_VCD_ARRAYS := +vcd_arrays
export DMN_SIM_COMPILE DMN_SIM_RUN DMN_SIM_RANDOM_INIT DMN_SIM_VCD_ARRAYS
# One simulation thread a run, for long runs side by side on a shared machine
DMN_SIM_ONE_THREAD := --threads 1 --build-threads 1

# $(call DMN_SIM,file list,top,seed,plusargs,cache folder)
DMN_SIM = poppy sim --cache $(5) -f $(1) --top $(2) --seed $(3) $(4)

# Elaboration as synthesis reads the design; refuses latches, combinational
# loops, undriven and multiply driven nets. The clock gate is a black box,
# because its simulation model holds the one intended latch.
DMN_MACROS := fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeregfile_64x64 fakeregfile_128x64
DMN_BLACKBOXES := $(DMN_MACROS) dmn_clock_gate

# $(call ELAB_CMD,top,file list,defines)
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches \
  $(addprefix --blackbox ,$(DMN_BLACKBOXES)) $(3) -f $(2)

# Slow-corner synthesis with the macros' Liberty views
# $(call SYNTH_CMD,top,file list,constraints,result folder)
SYNTH_CMD = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4)

# Layout: the stock OpenROAD flow with the router in place of openroad. It
# starts from the netlist of PNR_SYNTH_CMD, which also keeps the stages of
# synthesis for the equivalence check.
# $(call PNR_SYNTH_CMD,top,file list,constraints,result folder,units kept as modules)
PNR_SYNTH_CMD = DMN_SYNTH_STAGES=1 DMN_KEEP_UNITS='$(5)' \
  $(call SYNTH_CMD,$(1),$(2),$(3),$(4)) DMN_SMALL
PNR_FLOW_VARS = OPENROAD_EXE=$(shell command -v laypnr)

# Gate-level runs: the kit's cell models without their timing
DMN_GATE_SIM_OPTIONS := -nospecify

# Equivalence of a routed netlist with its RTL, through its synthesized netlist
# $(call EQUIV_CMD,top,file list,constraints,synthesized netlist,stages folder of its synthesis,routed netlist,result folder,defines)
EQUIV_CMD = tools/equiv.sh $(1) $(2) $(3) $(4) $(5) $(6) $(7) $(8)

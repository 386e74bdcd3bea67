# House tool commands. The Makefile calls these by step name only.

SIM_VERSION   = poppy --version
SYNTH_VERSION = gatesyn --version

# SIMULATION
# $(1) file list, $(2) top, $(3) seed, $(4) module started from a random state, $(5) plusargs
sim_run = poppy sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4) $(5)

# GATE-LEVEL SIMULATION
# The kit's cell models with their specify blocks off, so that the netlist starts from x.
# $(1) sources, $(2) top
gate_sim_run = poppy sim -nospecify $(1) --top $(2) --seed 1
# A C++ harness on the netlist, with Verilator's options. Verilator alone had not finished the
# front end of the small build's netlist after an hour, where this build takes a minute.
gate_build_run = poppy verilate $(1)

# ELABORATION CHECK
# Refuses latches, combinational loops, undriven and multiply driven nets. The macro models are
# trusted and not judged, because synthesis takes the macros as black boxes.
# $(1) top, $(2) parameters as NAME=VALUE, $(3) file lists
elab_run = gatesyn lint --top $(1) $(addprefix -G,$(2)) --rules chip --no-latches \
           $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix -f ,$(3))

# SYNTHESIS
# $(1) top, $(2) parameters, $(3) file lists, $(4) SDC, $(5) output folder, $(6) black boxes
synth_run = SYNTH_TOP='$(1)' SYNTH_PARAMS='$(2)' SYNTH_FILE_LISTS='$(3)' SYNTH_SDC='$(4)' \
            SYNTH_OUT='$(abspath $(5))' SYNTH_THREADS='$(JOBS)' SYNTH_BLACKBOXES='$(6)' \
            SYNTH_STDCELL_LIB='$(STDCELL_SLOW)' SYNTH_DONT_USE='$(DONT_USE_CELLS)' \
            SYNTH_MACRO_LIBS='$(SRAM_SLOW_LIBS)' SYNTH_TECH_LEF='$(TECH_LEF)' \
            SYNTH_STDCELL_LEF='$(STDCELL_LEF)' SYNTH_MACRO_LEFS='$(SRAM_LEFS)' \
            gatesyn tools/synth.tcl

# LAYOUT
# The router and placer run under OpenROAD-flow-scripts, which takes this binary as OPENROAD_EXE.
PNR_EXE     = $(shell command -v laypnr)
PNR_VERSION = laypnr -version

# EQUIVALENCE
# $(1) folder, $(2) top, $(3) netlist, $(4) synthesis stages, $(5) parameters, $(6) Liberty files,
# $(7) sources, $(8) black boxes
eq_run     = env EQ_BOXES='$(8)' tools/eqcheck_unit.sh $(1) $(2) $(3) $(4) '$(5)' '$(6)' $(7)
EQ_VERSION = eqcheck --version

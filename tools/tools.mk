# Commands and options of the simulator, synthesis, router and equivalence checker.
# Canned recipes take their arguments through $(call ...), with file lists given as
# paths relative to the repository root, because every tool is started from there.

POPPY   ?= poppy
GATESYN ?= gatesyn
LAYPNR  ?= laypnr
EQCHECK ?= eqcheck

TOOL_THREADS ?= 2

# event simulation
# $(call SIM_RUN,<file lists>,<top>,<seed>,<extra options>)
SIM_SEED  ?= 1
SIM_FLAGS ?= --build-threads $(TOOL_THREADS)
SIM_RUN    = $(POPPY) sim $(SIM_FLAGS) $(addprefix -f ,$(1)) --top $(2) --seed $(3) $(4)

# gate-level netlist with the kit's cell models, their specify blocks left out
SIM_NETLIST_FLAGS ?= -nospecify

# random power-up state of one module
# $(call SIM_RANDOM_STATE,<seed>,<module>)
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

# compiled simulation, Verilator options
# Warnings in testbench code do not stop the build, because the lint target holds the
# RTL to -Wall on its own.
# $(call SIM_VERILATE,<file lists>,<top>,<build folder>,<extra options>)
# $(call SIM_VERILATE_BIN,<top>,<build folder>) names the executable it builds.
SIM_VERILATE_FLAGS ?= --binary --timing --assert -Wno-fatal -j $(TOOL_THREADS)
SIM_VERILATE        = $(POPPY) verilate $(SIM_VERILATE_FLAGS) --Mdir $(3) \
                      $(addprefix -f ,$(1)) --top-module $(2) $(4)
SIM_VERILATE_BIN    = $(2)/V$(1)

# synthesis lint
# $(call SYN_LINT,<file lists>,<top>,<extra options>)
SYN_LINT_FLAGS ?= --rules chip --no-latches
SYN_LINT        = $(GATESYN) lint --top $(2) $(SYN_LINT_FLAGS) $(addprefix -f ,$(1)) $(3)

# synthesis lint that also fails on a warning not waived in SYN_LINT_WAIVERS, on an
# unreadable line of its output and on a waiver without a reason, its output in the log
# $(call SYN_LINT_CHECKED,<file lists>,<top>,<log>,<extra options>)
SYN_LINT_WAIVERS ?= tools/syn_lint_waivers.tsv
SYN_LINT_CHECKED  = python3 tools/syn_lint_check.py $(SYN_LINT_WAIVERS) $(3) $(call SYN_LINT,$(1),$(2),$(4))

# synthesis
# SYN_LIBS is set by the flow settings, with the macro libraries last.
# $(call SYN,<file lists>,<top>,<sdc>,<netlist>,<stages folder>,<extra options>)
SYN_LIBS     ?=
SYN_DONT_USE ?=
SYN_FLAGS    ?= --threads $(TOOL_THREADS) --same-polarity
SYN           = $(GATESYN) --top $(2) $(addprefix --lib ,$(SYN_LIBS)) --sdc $(3) -o $(4) \
                --stages $(5) $(SYN_FLAGS) $(foreach cells,$(SYN_DONT_USE),--dont-use '$(cells)') $(6) \
                $(addprefix -f ,$(1))

# extra options of SYN
# $(call SYN_BLACKBOX,<modules>)  boxes are written without parameters, as static timers need
# $(call SYN_STAT,<cell usage file>)
# $(call SYN_MEM_LIMIT,<bits>)  the largest array built from registers, tool default when empty
# $(call SYN_PARAMS,<name=value ...>)  parameters of the top module, also taken by EQ_REF
SYN_BLACKBOX  = $(if $(1),--boxes-by-parameters) $(addprefix --blackbox ,$(1))
SYN_STAT      = --stat $(1)
SYN_MEM_LIMIT = $(if $(1),--mem-max-bits $(1))
SYN_PARAMS    = $(addprefix -G ,$(1))

# synthesis of a whole build with the RAM macros as Liberty cells, by tools/syn_top.tcl
# Each report stands after a line "== <section>" in the log, for syn/synth_report.py.
# $(call SYN_TOP,<file list>,<top>,<sdc>,<output folder>,<largest register array in bits>,<liberty files>)
SYN_TOP_THREADS ?= $(TOOL_THREADS)
SYN_TOP = SYN_TOP_DONT_USE='$(SYN_DONT_USE)' $(GATESYN) tools/syn_top.tcl $(2) $(1) $(3) $(4) $(5) $(SYN_TOP_THREADS) $(6)

# a script of OpenROAD commands run on a netlist before placement, its inputs in the
# environment
# $(call NETLIST_TIME,<script>)
NETLIST_TIME = $(LAYPNR) -threads $(TOOL_THREADS) -exit $(1)

# summary of a synthesis log: cells, area and setup slack
# $(call SYN_SUMMARY,<log>)
SYN_SUMMARY = grep -E 'FLOW-04[0-2]' $(1)

# reference for the equivalence check
# $(call EQ_REF,<file lists>,<top>,<reference netlist>,<extra options>)
EQ_REF = $(GATESYN) ref --top $(2) $(addprefix --lib ,$(SYN_LIBS)) -o $(3) \
         --findings $(3).findings $(4) $(addprefix -f ,$(1))

# equivalence check, run inside the folder that holds the job file
# Only exit 0 is a pass. Exit 2 means no answer and must fail the step.
# $(call EQ,<job file>,<extra options>)
EQ = $(EQCHECK) --config $(1) $(2)

# job file of the equivalence check of a netlist against its reference, registers
# paired freely, one clock
# With dont_care as the last argument an x of the reference may stand for any value.
# $(call EQ_JOB,<top>,<reference>,<netlist>,<stages folder>,<free or dont_care>) > job.yaml
EQ_JOB = EQ_GOLDEN_X='$(or $(5),free)' $(abspath tools/eq_job.sh) $(1) $(2) $(3) $(4) $(SYN_LIBS)

# place and route through the OpenROAD flow scripts
# $(call PNR,<design config>,<netlist>,<sdc>,<make target>)
PNR_FLOW_MAKEFILE ?= $(FLOW_HOME)/Makefile
PNR = $(MAKE) -f $(PNR_FLOW_MAKEFILE) DESIGN_CONFIG=$(abspath $(1)) \
      OPENROAD_EXE=$(shell command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(abspath $(2)) \
      SDC_FILE=$(abspath $(3)) NUM_CORES=$(TOOL_THREADS) $(4)

# versions, for tools/README.rst
TOOL_VERSIONS = for tool in $(POPPY) $(GATESYN) $(LAYPNR) $(EQCHECK); do $$tool --version; done

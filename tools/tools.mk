# Commands of the team's simulator, synthesis, layout and equivalence tools.
# The Makefile and scripts outside tools/ use only the variables below.

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# simulation: $(call sim_cmd,file lists,C++ sources,top,seed,plusargs)
# One thread for the build and the run, so that a test takes the one core
# that the suite runner counts for it. The build's self-check is off because
# it forks twin runs beside the test, which draw on a second core, and in
# top_qr_time_8rx and top_event_order it hits an internal fault that sends
# the run on without n051-tuned, two to four times as slow. It checks
# Poppy's own build, not the design, and Verilator runs every test again.
sim_cmd = poppy sim --threads 1 --build-threads 1 --check off $(foreach list,$(1),-f $(list)) $(2) --top $(3) --seed $(4) $(5)

# a DPI library that the run loads instead of compiling C++ sources: $(call sim_lib,library.so)
sim_lib = -sv_lib $(basename $(1))

# parameters of the simulation top: $(call sim_param,NAME=VALUE ...)
sim_param = $(foreach assignment,$(1),-G $(assignment))

# random start state of the named modules, drawn from the seed
sim_random_init = --two-state=random:$(1) $(foreach module,$(2),--two-state-module $(module))

# macros of the simulation: $(call sim_define,NAME=VALUE ...)
sim_define = $(foreach define,$(1),-D $(define))

# Netlist simulation from X with the kit's cell models, their specify blocks
# off: $(call gls_sim_cmd,file lists,sources,top,seed,plusargs,cell models,defines)
# The cell models set their own timescale, so the bench gets the same one.
gls_sim_cmd = poppy sim -nospecify --timescale 1ns/10ps $(call sim_define,$(7)) \
  $(foreach cell,$(6),-v $(cell)) $(foreach list,$(1),-f $(list)) $(2) --top $(3) --seed $(4) $(5)

# synthesis lint of the whole design: $(call elab_cmd,top,trusted model files,file list)
elab_cmd = gatesyn lint --top $(1) --rules chip --no-latches $(foreach model,$(2),--ours $(model)) -f $(3)

# runs a lint command and fails on a warning not listed in elab_accepted.txt with its reason
elab_check = $(or $(PYTHON),python3) $(TOOLS_DIR)/elab_check.py --accepted $(TOOLS_DIR)/elab_accepted.txt --

# synthesis: $(call synth_cmd,top,file list,sdc,output folder,black-box modules)
synth_cmd = bash $(TOOLS_DIR)/synth.sh $(1) $(2) $(3) $(4) $(5)

# ports of a module as JSON in the layout of Yosys's: $(call ports_cmd,module,file list,output)
ports_cmd = gatesyn ports --top $(1) -f $(2) -o $(3)

TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# the team's tools must be installed; a missing one fails the step
.PHONY: tools-check
tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null 2>&1 || { echo "missing tool: $$tool"; exit 1; }; \
	done

# layout of one unit: $(call pnr_cmd,unit,top,output folder,config.mk,sdc,extra files)
pnr_cmd = bash $(TOOLS_DIR)/pnr.sh $(1) $(2) $(3) $(4) $(5) $(6)

# equivalence of a routed netlist: $(call equivalence_cmd,top,output folder,netlist,stages,extra files)
equivalence_cmd = bash $(TOOLS_DIR)/eqcheck.sh $(1) $(2) $(3) $(4) $(5)

# the routed netlist and the synthesis stages that pnr.sh leaves for a unit
pnr_netlist = $(1)/results/asap7/$(2)/base/6_final.v
pnr_stages  = $(1)/synth/stages

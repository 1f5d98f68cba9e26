# Commands of the simulator and the synthesis lint. The test runner fills the {fields} of the
# simulator commands for each test.

SIM_VERSION := poppy --version
SIM_CMD := poppy sim --cache {work} -f {files} --top {top} --seed {seed}
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {module}
SIM_BUILD_ONLY := --lint-only

SYNTH_VERSION := gatesyn --version

# $(1) top, $(2) flat file list, $(3) macro model files, $(4) macro module names
SYNTH_LINT = gatesyn lint --top $(1) --rules chip --no-latches \
	$(addprefix --ours ,$(3)) $(addprefix --blackbox ,$(4)) -f $(2)

# $(1) top, $(2) flat design file list, $(3) constraints, $(4) output folder, $(5) ASAP7 platform,
# $(6) LEF and slow Liberty files of the leaf blocks, kept as black boxes
SYNTH_THREADS ?= 4
SYNTH_RUN = tools/synth.sh $(1) $(2) $(3) $(4) $(5) $(SYNTH_THREADS) $(6)

# Layout runs the stock OpenROAD-flow-scripts flow with laypnr as its OpenROAD.
# $(1) unit, $(2) flow goals and variables
PNR_VERSION := laypnr -version
PNR_EXE := /usr/local/bin/laypnr
PNR_CORES ?= 3
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(call PNR_CONFIG,$(1)) DESIGN_NAME=$(1) \
	OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) $(2)

# $(1) top, $(2) flat design file list, $(3) routed netlist, $(4) stages folder of synthesis,
# $(5) output folder, $(6) ASAP7 platform, $(7) macro model files, $(8) leaf block modules
EQUIV_VERSION := eqcheck --version
# Units named here are compared from i_rst_n held low for two ticks. No unit needs it at present.
EQUIV_RESET_UNITS ?=
EQUIV_THREADS ?= 3
EQUIV_RUN = EQUIV_RESET=$(if $(filter $(1),$(EQUIV_RESET_UNITS)),i_rst_n) \
	EQUIV_THREADS=$(EQUIV_THREADS) \
	tools/equiv.sh $(1) $(2) $(3) $(4) $(5) $(6) '$(8)' $(7)

# A netlist runs with the platform's cell models and without their specify blocks.
# $(1) file list, $(2) top, $(3) seed, $(4) work folder
NETSIM_CELLS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
	$(ASAP7_DIR)/verilog/stdcell/empty.v
NETSIM_CMD = poppy sim --cache $(4) -nospecify -f $(1) --top $(2) --seed $(3)

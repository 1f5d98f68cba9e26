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

# $(1) top, $(2) flat design file list, $(3) constraints, $(4) output folder, $(5) ASAP7 platform
SYNTH_THREADS ?= 4
SYNTH_RUN = tools/synth.sh $(1) $(2) $(3) $(4) $(5) $(SYNTH_THREADS)

# Lint, tests, elaboration and synthesis of Dominica-AUD

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

TOP := dmn_top_covariance
TOP_LIST := rtl/$(TOP).f
DEFINES_full :=
DEFINES_small := +define+DMN_SMALL
# One job context: release 1.0's engine, linted and elaborated beside the shipped two
DEFINES_full1 := +define+DMN_ONE_CONTEXT
DEFINES_small1 := +define+DMN_SMALL +define+DMN_ONE_CONTEXT
BUILD := build
UNIT_TIMEOUT := 1800
# Unit runs and top-level tests run side by side, one per core. Under make -j
# the runners also take every job from make's job slots, so that all steps
# together keep to that one limit.
TEST_JOBS := $(shell nproc)
# Compiled Verilator images, shared by the test subset and coverage
IMAGES := $(BUILD)/images
# Runs on the simulator of record take a lower priority. The simulator spreads
# each run over two threads, and under make -j the proofs and the coverage runs,
# which set the length of a whole run, would otherwise share their cores.
SIM_NICE := nice -n 10

# Start and end time of a step in the log, for the time breakdown of a run
step_begin = started=$$(date +%s);
step_end = status=$$?; echo "step $@: $$(date -d @$$started +%T) to $$(date +%T)," \
  "$$(( $$(date +%s) - started )) s"; exit $$status

include tools/flow.mk

LINT_WAIVERS := rtl/lint_waivers.vlt

# The same top-level testbench under Verilator, on a subset of the tests. The
# subset runs on the coverage image of the covariance top, which is built once
# for both steps.
VERILATOR_TESTS := '^bitexact_k64_l16_b$$' '^corner_rejected$$' '^bus_error_signature$$' \
  '^abort_mid_sweep$$' '^reset_mid_traffic$$' '^registers$$' '^gate_wake$$' '^gate_close$$' \
  '^test_mode_job$$'
# The testbench's test tasks make one very large C++ function, which the
# compiler took over 20 minutes to optimize. Unoptimized and split, that file
# alone builds in about five minutes.
VERILATOR_OPTIONS := --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
  --x-initial unique --output-split-cfuncs 500
VERILATOR_RUN := {build}/obj/V{top} +verilator+seed+{seed} {plusargs}
VERILATOR_RANDOM_INIT := +verilator+rand+reset+2
BUILDS := full small full1 small1
TOPS := dmn_top_covariance dmn_top_sample
TOP_BUILDS := $(foreach top,$(TOPS),$(addprefix $(top)-,$(BUILDS)))
LINT_VERILATOR := $(addprefix lint-verilator-,$(TOP_BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(TOP_BUILDS))
ELAB := $(addprefix elab-,$(TOP_BUILDS))
# Top and build of a TOP-BUILD target stem
stem_top = $(word 1,$(subst -, ,$(1)))
stem_defines = $(DEFINES_$(word 2,$(subst -, ,$(1))))

# Unit testbench runs: name | bench | build | vector generator | plusargs.
# Builds as in BUILDS. {out} stands for the run's own folder under build/unit.
define UNIT_RUNS
scalar_full     | tb_scalar   | full  | dv/unit/scalar_vectors.py {out}                    | +vectors={out}/scalar_vectors_full.txt
scalar_small    | tb_scalar   | small | dv/unit/scalar_vectors.py {out} --small            | +vectors={out}/scalar_vectors_small.txt
datapath_16_16  | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 16 --out {out}   | +vectors={out}
datapath_16_12  | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 12 --out {out}   | +vectors={out}
datapath_128_32 | tb_datapath | full  | dv/unit/datapath_vectors.py --lanes 128 --rows 32 --out {out}  | +vectors={out}
datapath_128_65 | tb_datapath | full  | dv/unit/datapath_vectors.py --lanes 128 --rows 65 --out {out}  | +vectors={out}
datapath_128_100| tb_datapath | full  | dv/unit/datapath_vectors.py --lanes 128 --rows 100 --out {out} | +vectors={out}
datapath_128_128| tb_datapath | full  | dv/unit/datapath_vectors.py --lanes 128 --rows 128 --out {out} | +vectors={out}
datapath_16_16_k64      | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 16 --users 64 --sweeps 4 --seed 3 --out {out} | +vectors={out}
datapath_16_16_stress   | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 16 --users 16 --sweeps 3 --seed 22 --inv-sigma2 4294967295 --random-sigma-y 16000 --out {out} | +vectors={out}
datapath_16_13_big      | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 13 --users 16 --sweeps 3 --seed 6 --inv-sigma2 4294967295 --sigma2 4000 --power 20 --out {out} | +vectors={out}
datapath_16_12_im_sat   | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 12 --users 16 --sweeps 3 --seed 53 --inv-sigma2 4294967295 --random-sigma-y 16000 --im-saturation 20 --out {out} | +vectors={out}
datapath_16_16_h_first  | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 16 --users 16 --sweeps 3 --seed 5 --inv-sigma2 4294967295 --random-sigma-y 1000 --out {out} | +vectors={out}
datapath_16_16_flush    | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 16 --out {out} | +vectors={out} +runs=2 +flush_cycle=300
datapath_128_100_random | tb_datapath | full  | dv/unit/datapath_vectors.py --lanes 128 --rows 100 --random-sigma-y 16000 --inv-sigma2 4294967295 --out {out} | +vectors={out}
datapath_128_100_flush  | tb_datapath | full  | dv/unit/datapath_vectors.py --lanes 128 --rows 100 --out {out} | +vectors={out} +runs=2 +flush_cycle=300
datapath_pair_16_16          | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 16 --contexts 2 --out {out} | +vectors={out} +contexts
datapath_pair_16_12_flush    | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 12 --users 16 --sweeps 3 --seed 4 --contexts 2 --out {out} | +vectors={out} +contexts +pair_flush=300
datapath_pair_16_12_im_sat   | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 12 --users 16 --sweeps 3 --seed 53 --inv-sigma2 4294967295 --random-sigma-y 16000 --im-saturation 20 --contexts 2 --out {out} | +vectors={out} +contexts
datapath_pair_16_12_si_clamp | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 12 --users 16 --sweeps 3 --seed 24 --inv-sigma2 4294967295 --random-sigma-y 16000 --contexts 2 --out {out} | +vectors={out} +contexts
datapath_pair_128_100        | tb_datapath | full  | dv/unit/datapath_vectors.py --lanes 128 --rows 100 --contexts 2 --out {out} | +vectors={out} +contexts
datapath_pair_128_65_flush   | tb_datapath | full  | dv/unit/datapath_vectors.py --lanes 128 --rows 65 --contexts 2 --out {out} | +vectors={out} +contexts +pair_flush=700
datapath_build_16_8_m16          | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 8 --antennas 16 --amplitude 100 --extremes 0.1 --seed 11 --out {out} | +vectors={out} +build
datapath_build_16_12_m256_sat    | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 12 --antennas 256 --coherent 200 --seed 12 --out {out} | +vectors={out} +build
datapath_build_16_16_m256_ext    | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 16 --antennas 256 --extremes 1.0 --seed 13 --out {out} | +vectors={out} +build
datapath_build_16_16_m16_stall   | tb_datapath | small | dv/unit/datapath_vectors.py --lanes 16 --rows 16 --antennas 16 --amplitude 128 --stall-percent 30 --seed 14 --out {out} | +vectors={out} +build
datapath_build_128_32_m256       | tb_datapath | full  | dv/unit/datapath_vectors.py --lanes 128 --rows 32 --antennas 256 --amplitude 40 --extremes 0.02 --seed 15 --out {out} | +vectors={out} +build
datapath_build_128_65_m16_sat    | tb_datapath | full  | dv/unit/datapath_vectors.py --lanes 128 --rows 65 --antennas 16 --coherent 220 --extremes 0.05 --seed 16 --out {out} | +vectors={out} +build
datapath_build_128_100_m16       | tb_datapath | full  | dv/unit/datapath_vectors.py --lanes 128 --rows 100 --antennas 16 --amplitude 64 --inv-m 3000 --seed 17 --out {out} | +vectors={out} +build
datapath_build_128_128_m256_sat  | tb_datapath | full  | dv/unit/datapath_vectors.py --lanes 128 --rows 128 --antennas 256 --coherent 200 --extremes 0.02 --seed 18 --out {out} | +vectors={out} +build
engine_16_k64           | tb_engine | small | dv/unit/engine_vectors.py --build small --K 64 --L 16 --sweeps 3 --out {out} | +vectors={out}
engine_16_k64_alone     | tb_engine | small | dv/unit/engine_vectors.py --build small --K 64 --L 16 --sweeps 3 --out {out} | +vectors={out} +contexts=1
engine_16_k64_flush     | tb_engine | small | dv/unit/engine_vectors.py --build small --K 64 --L 16 --sweeps 3 --out {out} | +vectors={out} +flush_ctx=1 +flush_cycle=1530
engine_128_100_pair     | tb_engine | full  | dv/unit/engine_vectors.py --build full --K 64 --L 100 --sweeps 2 --out {out} | +vectors={out} +pair_limit=270
stream_16       | tb_stream   | small | dv/unit/stream_vectors.py --lanes 16 --out {out}   | +vectors={out}
stream_16_gaps  | tb_stream   | small | dv/unit/stream_vectors.py --lanes 16 --seed 2 --out {out} | +vectors={out} +gaps=30
stream_128      | tb_stream   | full  | dv/unit/stream_vectors.py --lanes 128 --out {out}  | +vectors={out}
stream_128_gaps | tb_stream   | full  | dv/unit/stream_vectors.py --lanes 128 --seed 2 --out {out} | +vectors={out} +gaps=30
stream_16_one_context | tb_stream | small1 | dv/unit/stream_vectors.py --lanes 16 --contexts 1 --out {out} | +vectors={out}
axi_dma         | tb_axi_dma  | full  |                                                    |
job_ctrl_1      | tb_job_ctrl | small |                                                    | +seed=1 +jobs=400
job_ctrl_2      | tb_job_ctrl | small |                                                    | +seed=2 +jobs=400 +abort_per_10000=5 +same_set_percent=90
job_ctrl_cell_free | tb_job_ctrl | small |                                                 | +seed=3 +jobs=1500 +cell_free_percent=60 +stream_error_per_10000=5 +cell_free_goals
axi_dma_deep    | tb_axi_dma  | full  |                                                    | +deep
axi_dma_one_context | tb_axi_dma | full1 |                                                  |
result_writer   | tb_result_writer | small |                                           |
cov_loader      | tb_cov_loader | small |                                              |
sequencer       | tb_sequencer | full |                                                 |
endef
export UNIT_RUNS

.PHONY: all lint test elab coverage formal synth synth-sample fullsize roc wordlength \
  wordlength-corners wordlength-input wordlength-cellfree model-check mutants clean \
  $(LINT_VERILATOR) $(LINT_SLANG) $(ELAB)

all: lint test elab

# Lint of both shipped builds
lint: $(LINT_VERILATOR) $(LINT_SLANG)

$(LINT_VERILATOR): lint-verilator-%:
	@$(step_begin) verilator --lint-only -Wall --top-module $(call stem_top,$*) \
	  $(call stem_defines,$*) $(LINT_WAIVERS) -f rtl/$(call stem_top,$*).f; $(step_end)

$(LINT_SLANG): lint-slang-%:
	@$(step_begin) slang --quiet -Werror --top $(call stem_top,$*) $(call stem_defines,$*) \
	  -f rtl/$(call stem_top,$*).f; $(step_end)

# Unit runs, the system tests of both tops and the Verilator subset, in four
# parts that make -j runs side by side. Every unit testbench needs a run in
# UNIT_RUNS. A unit run passes only if its vectors are written, the simulator
# succeeds and the closing count shows checks and no failure. Each part keeps
# its log and exit status, and the last line totals unit runs and system tests.
TEST_PARTS := test-units test-covariance test-sample test-verilator
.PHONY: $(TEST_PARTS)

test: $(TEST_PARTS)
	@passed=0; failed=0; status=0; \
	for part in $(TEST_PARTS); do \
	  cat $(BUILD)/$$part.log; \
	  [[ $$(cat $(BUILD)/$$part.status 2>/dev/null) == 0 ]] || status=1; \
	  counts=$$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' $(BUILD)/$$part.log | tail -n 1); \
	  if [[ $$counts =~ ([0-9]+)\ passed,\ ([0-9]+)\ failed ]]; then \
	    passed=$$((passed + BASH_REMATCH[1])); failed=$$((failed + BASH_REMATCH[2])); \
	  else \
	    echo "FAIL $(BUILD)/$$part.log: no closing count"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[[ $$status -eq 0 && $$failed -eq 0 ]]

# A part fails only through its status file, so that the total is printed under make -k
test_part_begin = mkdir -p $(BUILD); rm -f $(BUILD)/$@.status; $(step_begin)
test_part_end = > $(BUILD)/$@.log 2>&1; echo $$? > $(BUILD)/$@.status; $(step_end)

test-units:
	@$(test_part_begin) $(SIM_NICE) python3 dv/run_units.py --build-dir $(BUILD)/unit -j $(TEST_JOBS) \
	  --timeout $(UNIT_TIMEOUT) $(test_part_end)

test-covariance:
	@$(test_part_begin) $(SIM_NICE) python3 dv/run_tests.py --list dv/tests/tests.txt \
	  --build-dir $(BUILD)/test -j $(TEST_JOBS) $(test_part_end)

test-sample:
	@$(test_part_begin) $(SIM_NICE) python3 dv/run_tests.py --list dv/tests/tests_sample.txt \
	  --build-dir $(BUILD)/test-sample -j $(TEST_JOBS) $(test_part_end)

test-verilator:
	@$(test_part_begin) DMN_SIM_COMPILE='$(COVERAGE_COMPILE)' DMN_SIM_RUN='$(COVERAGE_RUN)' \
	  DMN_SIM_RANDOM_INIT='$(VERILATOR_RANDOM_INIT)' \
	  python3 dv/run_tests.py --list dv/tests/tests.txt $(addprefix --only ,$(VERILATOR_TESTS)) \
	  --build-dir $(BUILD)/verilator --image-dir $(IMAGES) -j $(TEST_JOBS) $(test_part_end)

# Elaboration of both builds as synthesis reads them
elab: $(ELAB)

$(ELAB): elab-%:
	@$(step_begin) $(call ELAB_CMD,$(call stem_top,$*),rtl/$(call stem_top,$*).f,$(call stem_defines,$*)); \
	  $(step_end)

# Formal proofs: every task of every .sby file under dv/formal, side by
# side; each must end PASS. The induction of the stream front end's owner
# queue at two contexts takes 11 to 15 minutes, close to the default limit.
# The runner starts the slowest tasks first.
FORMAL_JOBS := $(shell nproc)
formal:
	@$(step_begin) python3 dv/formal/run.py --build-dir $(BUILD)/formal -j $(FORMAL_JOBS) \
	  --timeout 1800; $(step_end)

# Line, branch and cover-point coverage of both tops under Verilator: the
# tests and unit runs of dv/tests/coverage.txt, each image built once, runs
# side by side, data merged per top. Fails below COVERAGE_TARGET percent of
# lines or branches in either top, on a failed run and on a cover point with
# no hit. Exclusions and their reasons are in dv/coverage_waivers.txt.
# dv/build_model.py builds the top-level testbench with the design's code at
# -O1 and the test code at -O0, as for the full-size runs: at -O1 that one
# file had not compiled after five minutes, and with everything at -O0 the
# runs took six to eight times as long. The unit benches, whose runs are short,
# build unoptimized and in one piece. {threads} is each image's share of the
# cores. The covariance top's image also serves the Verilator subset of the
# tests, and whichever step comes first builds it.
COVERAGE_TARGET := 90
COVERAGE_PLAN := dv/tests/coverage.txt
COVERAGE_COMPILE := verilator --cc --exe --main $(VERILATOR_OPTIONS) -j {threads} \
  --coverage-line --coverage-user --top-module {top} dv/coverage.vlt -f {filelist} \
  -Mdir {build}/obj && python3 dv/build_model.py {build}/obj --prefix V{top} -j {threads} \
  --fast-opt=-O1
COVERAGE_UNIT_COMPILE := verilator --binary $(VERILATOR_OPTIONS) -j {threads} \
  --coverage-line --coverage-user -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --top-module {top} dv/coverage.vlt -f {filelist} -Mdir {build}/obj
COVERAGE_RUN := {build}/obj/V{top} +verilator+seed+{seed} \
  +verilator+coverage+file+{folder}/coverage.dat {plusargs}
COVERAGE_MERGE := verilator_coverage --write {out} {inputs}

coverage:
	@mkdir -p $(BUILD); $(step_begin) \
	  DMN_SIM_COMPILE='$(COVERAGE_COMPILE)' DMN_SIM_UNIT_COMPILE='$(COVERAGE_UNIT_COMPILE)' \
	  DMN_SIM_RUN='$(COVERAGE_RUN)' DMN_SIM_RANDOM_INIT='$(VERILATOR_RANDOM_INIT)' \
	  COVERAGE_MERGE='$(COVERAGE_MERGE)' \
	  python3 dv/coverage.py --plan $(COVERAGE_PLAN) --build-dir $(BUILD)/coverage \
	  --image-dir $(IMAGES) --target $(COVERAGE_TARGET) -j $(TEST_JOBS) \
	  | tee $(BUILD)/coverage.log; $(step_end)

# Full-size synthesis at the slow corner; results in build/synth
synth:
	@mkdir -p $(BUILD)/synth
	$(call SYNTH_CMD,$(TOP),$(TOP_LIST),syn/constraints.sdc,$(BUILD)/synth) \
	  2>&1 | tee $(BUILD)/synth/synth.log
	@cat $(BUILD)/synth/results.txt

# The same for the sample top; results in build/sample/synth
synth-sample:
	$(MAKE) synth TOP=dmn_top_sample TOP_LIST=rtl/dmn_top_sample.f BUILD=$(BUILD)/sample

# Full-size jobs of dv/tests/fullsize.txt, outside CI, of 2 to 4 million
# cycles each. By default they run on the simulator of record with one thread
# a run, so that the three runs side by side take three cores.
# FULLSIZE_SIM=verilator runs them under Verilator instead, with the model
# built by dv/build_model.py: the design's code at -O1 and the testbench's
# test code, one C++ file of some 60 MB, at -O0. That file alone takes about
# 6 GB to compile. FULLSIZE_TESTS names the tests to run, all when empty (make
# fullsize FULLSIZE_TESTS=fullsize_sample), and FULLSIZE_JOBS sets both the
# compile jobs and the tests run side by side.
FULLSIZE_SIM := record
FULLSIZE_TESTS :=
FULLSIZE_JOBS := 3
FULLSIZE_COMPILE := verilator --cc --exe --main $(VERILATOR_OPTIONS) \
  --top-module {top} -f {filelist} -Mdir {build}/obj \
  && python3 dv/build_model.py {build}/obj --prefix V{top} -j $(FULLSIZE_JOBS) --fast-opt=-O1
FULLSIZE_ENV_verilator := DMN_SIM_COMPILE='$(FULLSIZE_COMPILE)' DMN_SIM_RUN='$(VERILATOR_RUN)' \
  DMN_SIM_RANDOM_INIT='$(VERILATOR_RANDOM_INIT)'
FULLSIZE_ENV_record := DMN_SIM_RUN='$(DMN_SIM_RUN) $(DMN_SIM_ONE_THREAD)'

fullsize:
	@mkdir -p $(BUILD)
	$(if $(filter verilator record,$(FULLSIZE_SIM)),,$(error FULLSIZE_SIM must be verilator or record))
	$(FULLSIZE_ENV_$(FULLSIZE_SIM)) python3 dv/run_tests.py --list dv/tests/fullsize.txt \
	  $(foreach test,$(FULLSIZE_TESTS),--only '^$(test)$$') --build-dir $(BUILD)/fullsize \
	  -j $(FULLSIZE_JOBS) | tee $(BUILD)/fullsize.log

# Layout of both tops at 16 lanes and 256 users, outside CI. Each top is
# synthesized on the small build, then laid out by the stock flow from that
# netlist; `make -j 2 pnr` runs the two side by side. Results in build/pnr.
PNR_TOPS := dmn_top_covariance dmn_top_sample
PNR_CORES := 2
PNR := $(addprefix pnr-,$(PNR_TOPS))
pnr_results = $(BUILD)/pnr/$(1)/flow/results/asap7/$(1)/base
# Units that the layout's synthesis keeps as modules, each proved against its
# RTL alone before the top is proved with them as black boxes
PNR_UNITS := dmn_regs dmn_job_ctrl dmn_axi_dma dmn_sig_store dmn_result_writer dmn_power_ctrl \
  dmn_pass_arbiter dmn_sequencer dmn_row_bcast dmn_tri_mem dmn_mac_lane dmn_mac_column \
  dmn_adder_tree dmn_scalar dmn_divider
PNR_UNITS_dmn_top_covariance := $(PNR_UNITS) dmn_cov_loader
PNR_UNITS_dmn_top_sample := $(PNR_UNITS) dmn_stream_rx dmn_cov_builder

.PHONY: pnr $(PNR)
pnr: $(PNR)
	python3 syn/pnr_report.py $(addprefix $(BUILD)/pnr/,$(PNR_TOPS))

$(PNR): pnr-%:
	rm -rf $(BUILD)/pnr/$*
	mkdir -p $(BUILD)/pnr/$*/flow
	$(call PNR_SYNTH_CMD,$*,rtl/$*.f,syn/constraints.sdc,$(BUILD)/pnr/$*/synth,$(PNR_UNITS_$*)) \
	  > $(BUILD)/pnr/$*/synth.log 2>&1
	cd $(BUILD)/pnr/$*/flow && unset MAKEFLAGS MFLAGS MAKELEVEL && \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) DMN_TOP=$* \
	  SYNTH_NETLIST_FILES=$(abspath $(BUILD)/pnr/$*/synth/$*.v) NUM_CORES=$(PNR_CORES) \
	  $(PNR_FLOW_VARS) > ../flow.log 2>&1

# Netlists of `make pnr`, outside CI: each routed netlist proved equal to its
# RTL unit by unit, one bit-exact test of each synthesized netlist, and both
# netlists of each top out of reset from unknown state. Results in build/gate.
# Each top runs two jobs of one signature set in the two contexts at once,
# checked at the ports and registers alone, since a netlist has none of the
# probes that the other two-context tests read.
GATE := $(addprefix gate-,$(PNR_TOPS))
GATE_TEST_dmn_top_covariance := --list dv/tests/tests.txt --only '^ctx_port_pair_sigs_k64_l16$$'
GATE_TEST_dmn_top_sample := --list dv/tests/tests_sample.txt --only '^sample_ctx_port_pair_sigs_l16$$'
GATE_DEFINES_dmn_top_sample := +define+DMN_SAMPLE_TOP
GATE_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
gate_models = $(abspath rtl/dmn_pkg.sv $(wildcard rtl/macros/*.sv)) $(GATE_CELL_MODELS)

.PHONY: gate $(GATE)
gate: $(GATE)

$(GATE): gate-%:
	@rm -rf $(BUILD)/gate/$*; mkdir -p $(BUILD)/gate/$*; status=0; \
	synthesized=$(abspath $(BUILD)/pnr/$*/synth/$*.v); \
	routed=$(abspath $(call pnr_results,$*)/6_final.v); \
	$(call EQUIV_CMD,$*,rtl/$*.f,syn/constraints.sdc,$$synthesized,$(BUILD)/pnr/$*/synth/stages,$$routed,$(BUILD)/gate/$*/equiv,DMN_SMALL) \
	  || status=1; \
	echo $(gate_models) $$synthesized | tr ' ' '\n' > $(BUILD)/gate/$*/synthesized.f; \
	DMN_SIM_RUN='$(DMN_SIM_RUN) $(DMN_GATE_SIM_OPTIONS)' python3 dv/run_tests.py $(GATE_TEST_$*) \
	  --design-list $(BUILD)/gate/$*/synthesized.f --build-dir $(BUILD)/gate/$*/test || status=1; \
	for netlist in synthesized routed; do \
	  { echo +define+DMN_SMALL $(GATE_DEFINES_$*) $(gate_models) $${!netlist} \
	    $(abspath dv/tb/tb_gate_reset.sv); } | tr ' ' '\n' > $(BUILD)/gate/$*/reset_$$netlist.f; \
	  $(call DMN_SIM,$(BUILD)/gate/$*/reset_$$netlist.f,tb_gate_reset,1,$(DMN_GATE_SIM_OPTIONS),$(BUILD)/gate/$*/cache) \
	    > $(BUILD)/gate/$*/reset_$$netlist.log 2>&1 \
	    && grep -Eq '^gate_reset: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/gate/$*/reset_$$netlist.log \
	    && echo "PASS reset from unknown state, $$netlist netlist of $*" \
	    || { echo "FAIL reset from unknown state, $$netlist netlist of $* (see $(BUILD)/gate/$*)"; status=1; }; \
	done; \
	exit $$status

# Long random job streams on more seeds, outside CI
.PHONY: random-long
random-long:
	python3 dv/run_tests.py --list dv/tests/random_long.txt --build-dir $(BUILD)/random-long -j 2

roc:
	python3 dv/model/roc.py $(if $(ROC_JOBS),-j $(ROC_JOBS))

# Deliberate test bugs, each applied to a copy of the RTL
MUTANT_JOBS := 4
# Rows to run, all when empty (make mutants MUTANTS="M55 M56")
MUTANTS :=
mutants:
	@mkdir -p $(BUILD); $(step_begin) \
	  $(SIM_NICE) python3 dv/mutants/run.py --build-dir $(BUILD)/mutants -j $(MUTANT_JOBS) \
	  $(addprefix --only ,$(MUTANTS)) | tee $(BUILD)/mutants.log; $(step_end)

wordlength:
	python3 dv/model/wordlength.py

# Bit-accurate against double model at the six corners of the run-time range,
# and the one-node scan at K = 256
wordlength-corners:
	python3 dv/model/wordlength.py --corners --scan

# Bit-accurate against double model at four input levels, on the first 50 trials of make roc
wordlength-input:
	python3 dv/model/wordlength.py --part scaling --trials 50

# One node of the cell-free step at a time, on the first 4 cell-free trials of make roc
wordlength-cellfree:
	python3 dv/model/wordlength.py --cellfree

model-check:
	python3 dv/model/check_inverse.py
	python3 dv/model/dmn_double.py

clean:
	rm -rf $(BUILD)

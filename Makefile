# Coldwater-DEMOD checks, tests and the ASAP7 flow

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DELETE_ON_ERROR:
.SUFFIXES:

TOP ?= cw_demod
UNIT ?= $(TOP)
BUILD ?= build
VENV ?= $(BUILD)/venv
PYTHON ?= $(VENV)/bin/python
FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
JOBS ?= 2

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
SBY ?= sby
VERIBLE_FORMAT ?= verible-verilog-format

LISTS_DIR := $(BUILD)/lists

# Shipped builds

# Each build is a file list and a top module (list:top). A list names its top modules in its first
# line (// top: cw_xxx). Until the top module exists every unit list in rtl/ is linted on its own.
FILE_LISTS ?= $(if $(wildcard rtl/$(TOP).sv),rtl/$(TOP).f,$(filter-out %_sva.f,$(wildcard rtl/*.f)))
list_tops = $(shell sed -n '1s:^// *top\: *::p' $(1))
BUILDS ?= $(foreach list,$(FILE_LISTS),$(addprefix $(list):,$(call list_tops,$(list))))
LISTS_WITHOUT_TOP := $(strip $(foreach list,$(FILE_LISTS),$(if $(call list_tops,$(list)),,$(list))))

build_list = $(word 1,$(subst :, ,$(1)))
build_top = $(word 2,$(subst :, ,$(1)))
list_name = $(basename $(notdir $(1)))
BUILD_LISTS := $(sort $(foreach build,$(BUILDS),$(call build_list,$(build))))
BUILD_TOPS := $(foreach build,$(BUILDS),$(call build_top,$(build)))

# File list words with nested lists expanded and the assertion files left out, which gives the
# synthesis view of a list
rtl_words = $(foreach word,$(shell sed -e 's://.*::' -e 's:^ *-[fF]  *:@:' $(1)),$(if $(findstring /sva/,$(word))$(filter @%_sva.f,$(word)),,$(if $(filter @%,$(word)),$(call rtl_words,$(word:@%=%)),$(word))))

# ASAP7 cells that the RTL instantiates
ASAP7_LIBS := $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
	$(ASAP7_DIR)/lib/NLDM/fakeram7_256x32.lib \
	$(ASAP7_DIR)/lib/NLDM/fakeram7_64x256.lib

# Lint waivers

# A checker's disable iff (!rst_n) counts as a synchronous use of the asynchronous reset. Only the
# simulation view takes this waiver. The synthesis view of the same RTL is linted without it.
VERILATOR_SIM_WAIVERS := -Wno-SYNCASYNCNET

# A unit build uses only part of the shared packages, so unused package constants are reported
# only when the whole design is linted
unit_waivers = $(if $(filter $(TOP),$(1)),,$(LISTS_DIR)/unit_waivers.vlt)

# The cell stubs have ports and no body
SLANG_ASAP7_WAIVERS := --suppress-warnings $(LISTS_DIR)/asap7_cells.v

VERILATOR_LINT := $(VERILATOR) --quiet --lint-only -Wall
SLANG_LINT := $(SLANG) -q -Werror

.PHONY: all help lint elab test coverage formal ber acquisition ebn0 lock-artm format mutants mutants-ci synth pnr pnr-report gls power tools
all: lint elab test

help:
	@echo "CI targets: lint elab coverage formal mutants-ci"
	@echo "Other targets: test ber acquisition ebn0 lock-artm format mutants synth power pnr (UNIT=cw_xxx)"
	@echo "Builds: $(BUILDS)"

tools:
	@for tool in $(VERILATOR) $(SLANG) $(YOSYS) $(SBY); do \
	  command -v $$tool > /dev/null || { echo "$$tool not found on PATH"; exit 1; }; \
	done

# Derived file lists

$(LISTS_DIR)/asap7_cells.v: $(ASAP7_LIBS) | tools $(LISTS_DIR)
	TMPDIR=/tmp $(YOSYS) -q -p "read_liberty -lib $(ASAP7_LIBS); write_verilog -blackboxes $@.body"
	@# Cell stubs have ports and no body, so unused and undriven warnings mean nothing there
	{ echo '/* verilator lint_off UNUSEDSIGNAL */'; echo '/* verilator lint_off UNDRIVEN */'; cat $@.body; } > $@
	@rm -f $@.body

$(LISTS_DIR)/unit_waivers.vlt: | $(LISTS_DIR)
	printf '%s\n' '`verilator_config' 'lint_off -rule UNUSEDPARAM -file "*_pkg.sv"' > $@

define list_rules
$(LISTS_DIR)/$(call list_name,$(1)).rtl.f: $(1) FORCE | $(LISTS_DIR)
	$$(file > $$@,$$(call rtl_words,$(1)))

$(LISTS_DIR)/$(call list_name,$(1)).asap7.f: $(1) FORCE | $(LISTS_DIR)
	$$(file > $$@,+define+CW_ASAP7 $$(call rtl_words,$(1)))
endef
$(foreach list,$(BUILD_LISTS),$(eval $(call list_rules,$(list))))

$(LISTS_DIR):
	mkdir -p $@

.PHONY: FORCE
FORCE:

# Lint: Verilator and slang on the simulation and synthesis view of each build. The simulation view
# takes the checkers of a list's companion rtl/<name>_sva.f when there is one.
sva_list = $(addprefix -f ,$(wildcard $(basename $(1))_sva.f))

define lint_rule
.PHONY: lint-$(2)
lint-$(2): $(LISTS_DIR)/$(3).asap7.f $(LISTS_DIR)/asap7_cells.v $(call unit_waivers,$(2)) | tools
	$(VERILATOR_LINT) $(call unit_waivers,$(2)) $(VERILATOR_SIM_WAIVERS) -f $(1) $(call sva_list,$(1)) --top-module $(2)
	$(SLANG_LINT) -f $(1) $(call sva_list,$(1)) --top $(2)
	$(VERILATOR_LINT) $(call unit_waivers,$(2)) -f $(LISTS_DIR)/$(3).asap7.f -v $(LISTS_DIR)/asap7_cells.v --top-module $(2)
	$(SLANG_LINT) $(SLANG_ASAP7_WAIVERS) -f $(LISTS_DIR)/$(3).asap7.f -v $(LISTS_DIR)/asap7_cells.v --top $(2)
endef
$(foreach build,$(BUILDS),$(eval $(call lint_rule,$(call build_list,$(build)),$(call build_top,$(build)),$(call list_name,$(call build_list,$(build))))))

# Every list must name its top, and there must be something to check
CHECK_BUILDS = test -z "$(LISTS_WITHOUT_TOP)" || { echo "$(LISTS_WITHOUT_TOP): no // top: line"; exit 1; }; \
	test -n "$(BUILDS)" || { echo "no file lists in rtl/"; exit 1; }

lint: $(addprefix lint-,$(BUILD_TOPS))
	@$(CHECK_BUILDS)
	@echo "lint: $(words $(BUILDS)) builds clean"

# Elaboration: Yosys on the behavioural and the ASAP7 view of each build

# Yosys keeps the front end's messages in its log, so they are shown from there on failure
ELAB = TMPDIR=/tmp $(YOSYS) -q -l $(3).log -c scripts/elab.tcl -- $(1) $(2) $(3).rtlil $(4) \
	|| { grep -i -A3 -E 'error|undriven|problem' $(3).log; exit 1; }

define elab_rule
.PHONY: elab-$(2)
elab-$(2): $(LISTS_DIR)/$(3).rtl.f $(LISTS_DIR)/$(3).asap7.f | tools
	$$(call ELAB,$(LISTS_DIR)/$(3).rtl.f,$(2),$(LISTS_DIR)/$(2).rtl)
	$$(call ELAB,$(LISTS_DIR)/$(3).asap7.f,$(2),$(LISTS_DIR)/$(2).asap7,$(ASAP7_LIBS))
endef
$(foreach build,$(BUILDS),$(eval $(call elab_rule,$(call build_list,$(build)),$(call build_top,$(build)),$(call list_name,$(call build_list,$(build))))))

elab: $(addprefix elab-,$(BUILD_TOPS))
	@$(CHECK_BUILDS)
	@echo "elab: $(words $(BUILDS)) builds clean"

# Tests: pytest collects test_*.py under dv/ (or TESTS), and cocotb benches build in $(BUILD)/benches/, one
# build for each set of build inputs, which every test and shard with the same inputs shares. The tests run in
# SHARDS pytest processes (at most SHARDS_MAX). A narrowed TESTS runs in one process unless SHARDS is given.
#
# First a pytest pass that only collects calls the prebuild function of every test module that has one (the
# top-level model) with PREBUILD_JOBS compile jobs, so the shards start on a built model. Then each shard,
# given CW_TEST_SHARD=i/n, takes the next test not yet taken by another, longest first by dv/test_times.tsv
# (see dv/conftest.py).

PYTEST_FLAGS ?= -ra
TESTS ?= dv
SHARDS_MAX := 6
SHARDS ?= $(if $(filter-out dv,$(TESTS)),1,$(shell nproc))
PREBUILD_JOBS ?= $(shell nproc)

# Every Verilator build compiles the same runtime sources, which ccache keeps when it is there
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

TEST_TOOLS = test -x $(PYTHON) || { echo "$@: no Python at $(PYTHON); .ci/run sets up $(VENV)"; exit 1; }; \
	command -v $(VERILATOR) > /dev/null || { echo "$@: $(VERILATOR) not found on PATH"; exit 1; }

TEST_ENV = CW_BUILD_ROOT=$(abspath $(1)) PYTHONPATH=$(abspath dv/model)

# Sharded pytest run into the build root $(1) with the extra environment $(2). Each shard logs to
# $(1)/test_shard_<i>.log. The logs are printed when every shard is done, followed by the shard times and
# the summed counts, and the times of every test go to $(1)/test_times.tsv. The run fails when the prebuild
# fails, when a shard fails or collects nothing (pytest exit 5), when the shards collected different tests
# and when a collected test was taken by no shard.
define run_shards
( case "$(SHARDS)" in ''|0|*[!0-9]*) echo "$@: SHARDS=$(SHARDS) is not a shard count"; exit 1;; esac; \
  count=$$(( $(SHARDS) < $(SHARDS_MAX) ? $(SHARDS) : $(SHARDS_MAX) )); \
  shards=$(abspath $(1))/shards; \
  mkdir -p $(1); rm -rf $(1)/test_shard_*.log $(1)/test_times.tsv $$shards; mkdir -p $$shards; \
  start=$$(date +%s); \
  env $(2) CW_PREBUILD=1 CW_BUILD_JOBS=$(PREBUILD_JOBS) $(call TEST_ENV,$(1)) \
    $(PYTHON) -m pytest -p no:cacheprovider --collect-only -q $(PYTEST_FLAGS) $(TESTS) > $(1)/prebuild.log 2>&1 \
    || { cat $(1)/prebuild.log; echo "$@: prebuild failed, log in $(1)/prebuild.log"; exit 1; }; \
  grep '^prebuild:' $(1)/prebuild.log || true; \
  echo "$@: prebuild took $$(( $$(date +%s) - start )) s"; \
  pids=(); \
  for shard in $$(seq 1 $$count); do \
    log=$(1)/test_shard_$$shard.log; \
    ( begin=$$(date +%s); status=0; \
      env $(2) CW_TEST_SHARD=$$shard/$$count CW_SHARD_DIR=$$shards CW_BUILD_JOBS=$(JOBS) $(call TEST_ENV,$(1)) \
        $(PYTHON) -m pytest -p no:cacheprovider $(PYTEST_FLAGS) $(TESTS) > $$log 2>&1 || status=$$?; \
      echo "shard $$shard/$$count: exit $$status after $$(( $$(date +%s) - begin )) s" >> $$log; \
      exit $$status ) & \
    pids+=($$!); \
  done; \
  echo "$@: $$count shards, logs in $(1)/test_shard_<i>.log"; \
  failed=""; \
  for shard in $$(seq 1 $$count); do wait $${pids[$$((shard - 1))]} || failed="$$failed $$shard"; done; \
  for shard in $$(seq 1 $$count); do echo "==== shard $$shard/$$count"; cat $(1)/test_shard_$$shard.log; done; \
  echo "==== $@ summary"; \
  for shard in $$(seq 1 $$count); do \
    log=$(1)/test_shard_$$shard.log; \
    echo "$$(tail -n 1 $$log): $$(grep -E '^=+ .* in [0-9.]+s' $$log | tail -n 1 | tr -d '=' || true)"; \
  done; \
  awk '/^=+ .* in [0-9.]+s/ { for (i = 2; i < NF; i++) \
    if ($$i ~ /^[0-9]+$$/ && $$(i + 1) !~ /^deselected/) { label = $$(i + 1); sub(/,$$/, "", label); \
    sum[label] += $$i } } END { line = ""; for (label in sum) line = line sprintf("%s%d %s", \
    line == "" ? "" : ", ", sum[label], label); print "all shards: " line }' $(1)/test_shard_*.log; \
  for shard in $$(seq 1 $$count); do \
    if [[ ! -f $$shards/collected_$$shard.txt ]]; then \
      echo "$@: shard $$shard listed no tests, so dv/conftest.py did not shard it"; failed="$$failed $$shard"; \
    elif ! cmp -s $$shards/collected_1.txt $$shards/collected_$$shard.txt; then \
      echo "$@: shard $$shard did not collect the tests of shard 1"; failed="$$failed $$shard"; \
    fi; \
  done; \
  cat $$shards/*.claim 2> /dev/null | sort > $$shards/taken.txt; \
  sort $$shards/collected_1.txt 2> /dev/null | diff - $$shards/taken.txt > $$shards/not_taken.txt \
    || { echo "$@: tests that no shard took:"; cat $$shards/not_taken.txt; failed="$$failed (tests not taken)"; }; \
  { echo "# Seconds per test, setup and teardown included, from $@ with $$count shards (copy to dv/test_times.tsv)"; \
    sort $$shards/times_*.tsv 2> /dev/null; } > $(1)/test_times.tsv; \
  echo "$@: wall time $$(( $$(date +%s) - start )) s"; \
  test -z "$$failed" || { echo "$@: failed shards:$$failed"; exit 1; } )
endef

test:
	@$(TEST_TOOLS)
	@$(call run_shards,$(BUILD),CW_COVERAGE=0)

# Line and branch coverage over the same sharded run, with CW_COVERAGE=1 and its own build root. Every run
# writes its own data file, and old data is removed first, so a run that writes nothing is caught.
# scripts/coverage_report.py merges the data, writes the report and the annotated sources, and fails below
# COVERAGE_MINIMUM percent of lines or of branches. The report is written even when a test failed.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_MINIMUM ?= 90
VERILATOR_COVERAGE ?= verilator_coverage

coverage:
	@$(TEST_TOOLS)
	@command -v $(VERILATOR_COVERAGE) > /dev/null || { echo "coverage: $(VERILATOR_COVERAGE) not found on PATH"; exit 1; }
	mkdir -p $(COVERAGE_DIR)
	rm -rf $(COVERAGE_DIR)/coverage_runs.txt $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/report.txt \
	  $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/normalized
	find $(COVERAGE_DIR) -name 'coverage_*.dat' -delete
	@status=0; \
	$(call run_shards,$(COVERAGE_DIR),CW_COVERAGE=1) || status=1; \
	$(PYTHON) scripts/coverage_report.py $(COVERAGE_DIR) --verilator-coverage $(VERILATOR_COVERAGE) \
	  --minimum $(COVERAGE_MINIMUM) || status=1; \
	exit $$status

# Formal proofs: every dv/formal/*.sby with its default tasks, one work folder per task in
# $(BUILD)/formal. A task passes only when its status file reads PASS, so a failed, undecided,
# crashed or timed-out proof fails the target.
FORMAL_SBY := $(sort $(wildcard dv/formal/*.sby))
# CI runs the proofs beside the coverage shards, so each proof gets room for a loaded machine. A proof that
# runs out of time still fails.
FORMAL_TIMEOUT ?= 1800

formal:
	@command -v $(SBY) > /dev/null || { echo "formal: $(SBY) not found on PATH"; exit 1; }
	@test -n "$(FORMAL_SBY)" || { echo "formal: no dv/formal/*.sby"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@failed=""; \
	for sby_file in $(FORMAL_SBY); do \
	  name=$$(basename $$sby_file .sby); \
	  rm -rf $(BUILD)/formal/$${name}_*; \
	  result=PASS; \
	  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(BUILD)/formal/$$name $$sby_file \
	    > $(BUILD)/formal/$$name.log 2>&1 || result=FAIL; \
	  tasks=$$(ls $(BUILD)/formal/$${name}_*/status 2> /dev/null || true); \
	  test -n "$$tasks" || result=FAIL; \
	  for task in $$tasks; do grep -q '^PASS' $$task || result=FAIL; done; \
	  echo "formal: $$name $$result"; \
	  test $$result = PASS || failed="$$failed $$name"; \
	done; \
	test -z "$$failed" || { echo "formal: failed:$$failed, logs in $(BUILD)/formal"; exit 1; }

# BER of the bit-exact models against the float detectors, outside CI (the SOQPSK channel runs take about
# 17 minutes on 3 processes, the PCM/FM channel run about 45 minutes on 2 and about an hour on 2 from
# acquisition, the ARTM channel runs about 25 minutes of CPU a point in tracking and about 35 from acquisition
# at either rate)
BER_FLAGS ?= --bits 1000000
# The SOQPSK and PCM/FM channels also run from acquisition with the recommended settings, counting after 5,000
# symbols
BER_ACQUIRE_FLAGS ?= --frame-symbols 10000 --settle 5000
# ARTM from acquisition counts after 6,000 symbols, because at 10 dB its first lock can come after symbol 5,000
BER_ARTM_ACQUIRE_FLAGS ?= --frame-symbols 12000 --settle 6000

ber:
	@test -x $(PYTHON) || { echo "ber: no Python at $(PYTHON); .ci/run sets up $(VENV)"; exit 1; }
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.ber_fixed $(BER_FLAGS) --mode soqpsk_mil soqpsk_tg
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.ber_fixed $(BER_FLAGS) --mode soqpsk_mil --sps 5.3 \
	  --ebn0 9.0 --float-ebn0 8.5 8.75 9.25
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.ber_fixed $(BER_FLAGS) --mode pcm_fm --processes 2 \
	  --float-ebn0 8.5
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.ber_fixed $(BER_FLAGS) --mode artm --sps 8
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.ber_fixed $(BER_FLAGS) --mode artm --sps 4
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.ber_fixed $(BER_FLAGS) $(BER_ARTM_ACQUIRE_FLAGS) \
	  --mode artm --sps 8 --acquire
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.ber_fixed $(BER_FLAGS) $(BER_ARTM_ACQUIRE_FLAGS) \
	  --mode artm --sps 4 --acquire
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.ber_fixed $(BER_FLAGS) $(BER_ACQUIRE_FLAGS) --mode pcm_fm \
	  --acquire --processes 2 --float-ebn0 8.5
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.fixed_pcmfm $(BER_FLAGS)
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.fixed_artm $(BER_FLAGS)
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.ber_fixed $(BER_FLAGS) $(BER_ACQUIRE_FLAGS) \
	  --mode soqpsk_mil soqpsk_tg --acquire

# Lock times of the bit-exact model over random starts, outside CI (3 to 10 minutes a mode on 2 processes, and
# about 15 for the 400 PCM/FM starts on a loaded machine). Starts alternate between 4 and 8 samples per symbol,
# so PCM/FM at h = 0.7 takes 400 to get 200 at each rate, and h = 0.55 and 0.9 take 50 each.
ACQUISITION_FLAGS ?= --starts 200
ACQUISITION_PCMFM_FLAGS ?= --starts 400
ACQUISITION_INDEX_FLAGS ?= --starts 50

acquisition:
	@test -x $(PYTHON) || { echo "acquisition: no Python at $(PYTHON); .ci/run sets up $(VENV)"; exit 1; }
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.acquisition $(ACQUISITION_FLAGS) --processes $(JOBS) \
	  --mode soqpsk_mil soqpsk_tg
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.acquisition $(ACQUISITION_PCMFM_FLAGS) --processes $(JOBS) \
	  --mode pcm_fm
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.acquisition $(ACQUISITION_INDEX_FLAGS) --processes $(JOBS) \
	  --mode pcm_fm_h0.55 pcm_fm_h0.9

# EBN0 readings of the bit-exact model in tracking from 6 to 15 dB, every mode, outside CI (8 minutes on 2 idle
# cores)
EBN0_FLAGS ?= --seeds 5

ebn0:
	@test -x $(PYTHON) || { echo "ebn0: no Python at $(PYTHON); .ci/run sets up $(VENV)"; exit 1; }
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.ebn0_table $(EBN0_FLAGS) --processes $(JOBS)
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.ebn0_table --noise-free --seeds 2 --processes $(JOBS)

# ARTM lock time and BER after lock over random starts of the bit-exact channel, outside CI (about 10 minutes
# on 2 processes)
lock-artm:
	@test -x $(PYTHON) || { echo "lock-artm: no Python at $(PYTHON); .ci/run sets up $(VENV)"; exit 1; }
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.lock_sweep --starts 200 --sps 8 --first-seed 1000 \
	  --processes $(JOBS)
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.lock_sweep --starts 200 --sps 4 --first-seed 1000 \
	  --processes $(JOBS)
	PYTHONPATH=$(abspath dv/model) $(PYTHON) -m cwmodel.lock_sweep --cells --starts 20 --sps 8 --processes $(JOBS)

format:
	$(VERIBLE_FORMAT) --inplace rtl/*.sv rtl/sva/*.sv

# Mutants: deliberate one-line RTL faults, each run against its test on a copy of the repository

MUTANT_ENV = PYTHON=$(abspath $(PYTHON)) BUILD=$(abspath $(BUILD))
mutants:
	$(MUTANT_ENV) scripts/run_mutants.sh

# CI runs one mutant per core, each compiled with one job
MUTANT_JOBS ?= $(shell nproc)

mutants-ci:
	$(MUTANT_ENV) scripts/run_mutants.sh -j $(MUTANT_JOBS) --units dv/mutants/units_ci.txt

# OpenROAD flow on ASAP7, outside CI: synth takes the whole design, pnr one unit (UNIT=cw_xxx)

NUM_CORES ?= $(shell nproc)

# Top-level parameters of a reduced build as name and value pairs (PARAMS="NUM_CHANNELS 1"). The flow hands
# them to the front end, and the build gets a flow variant named after them, so its results sit beside those
# of the full size.
PARAMS ?=
empty :=
space := $(empty) $(empty)
FLOW_VARIANT = $(if $(strip $(PARAMS)),$(subst $(space),_,$(strip $(PARAMS))),base)
orfs = $(MAKE) -C $(BUILD)/orfs/$(1) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$(1) NUM_CORES=$(NUM_CORES) \
	FLOW_VARIANT=$(FLOW_VARIANT) $(if $(strip $(PARAMS)),VERILOG_TOP_PARAMS="$(strip $(PARAMS))")

STA ?= sta
SYNTH_DIR := $(BUILD)/orfs/$(TOP)
SYNTH_NETLIST = $(SYNTH_DIR)/results/asap7/$(TOP)/$(FLOW_VARIANT)/1_2_yosys.v
asap7_corner_libs = $(wildcard $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_*_RVT_$(1)_nldm_2*.lib*) \
	$(ASAP7_DIR)/lib/NLDM/fakeram7_256x32.lib $(ASAP7_DIR)/lib/NLDM/fakeram7_64x256.lib
sta_env = CW_LIBS="$(call asap7_corner_libs,$(1))" CW_NETLIST=$(SYNTH_NETLIST) CW_TOP=$(TOP) \
	CW_SDC=syn/constraint.sdc

# The netlist is timed at the slow corner as soon as it is written
synth:
	@mkdir -p $(SYNTH_DIR)
	$(call orfs,$(TOP)) synth
	$(call sta_env,SS) $(STA) -no_init -exit scripts/synth_timing.tcl > $(SYNTH_DIR)/timing_$(FLOW_VARIANT).txt
	grep -E '^(wns|worst slack)|slack \(' $(SYNTH_DIR)/timing_$(FLOW_VARIANT).txt | head -3
	sed -n '/design hierarchy/,$$p' $(SYNTH_DIR)/reports/asap7/$(TOP)/$(FLOW_VARIANT)/synth_stat.txt \
	  | grep -E ' cells$$|DFF|fakeram|Chip area for top' \
	  || grep -E ' cells$$|DFF|fakeram|Chip area for module' $(SYNTH_DIR)/reports/asap7/$(TOP)/$(FLOW_VARIANT)/synth_stat.txt

# Dynamic power at the typical corner, with the activity of a traced top-level run, outside CI. It takes
# the netlist of make synth, of the whole design or, with TOP=cw_channel, of one channel that is given
# each channel's activity in turn.
POWER_DIR := $(BUILD)/top_power/run

power:
	@test -f $(SYNTH_NETLIST) || { echo "power: no netlist at $(SYNTH_NETLIST), run make synth first"; exit 1; }
	@test -x $(PYTHON) || { echo "power: no Python at $(PYTHON); .ci/run sets up $(VENV)"; exit 1; }
	CW_BUILD_ROOT=$(abspath $(BUILD)) CW_BUILD_JOBS=$(JOBS) PYTHONPATH=$(abspath dv/model) \
	  $(PYTHON) -m pytest -p no:cacheprovider $(PYTEST_FLAGS) dv/tb/top/power_run.py
	$(PYTHON) scripts/saif_activity.py $(POWER_DIR)/activity.saif > $(POWER_DIR)/activity.txt
	CW_ACTIVITY=$(POWER_DIR)/activity.txt $(call sta_env,TT) $(STA) -no_init -exit scripts/power.tcl \
	  > $(POWER_DIR)/power.txt
	grep -E '^channel|flops with|^Total|g_channel|^ *[0-9.e+-]+ +[0-9.e+-]+ +[0-9.e+-]+ +[0-9.e+-]+ +u_' \
	  $(POWER_DIR)/power.txt

# Gate-level tests of a synthesized netlist, outside CI. The four-channel netlist is too large to simulate, so
# the netlist is that of make synth TOP=cw_demod PARAMS="NUM_CHANNELS 1", made first when it is missing.
# Icarus starts every flop at X and runs reset and the bring-up, and in a second run a short frame, failing on X
# or Z on a control output at any sampled edge. Verilator starts every flop at a random value and runs GLS_TEST
# bit for bit against the model, on the netlist flattened by Yosys (6 GB). The target runs both and fails if
# either fails.
GLS_PARAMS ?= NUM_CHANNELS 1
GLS_TEST ?= bit_identical_4000_symbols
GLS_NETLIST = $(BUILD)/orfs/cw_demod/results/asap7/cw_demod/$(subst $(space),_,$(GLS_PARAMS))/1_2_yosys.v
gls_env = CW_NETLIST=$(abspath $(GLS_NETLIST)) CW_NETLIST_SIMULATOR=$(1) CW_CELL_MODELS=$(ASAP7_DIR)/verilog/stdcell \
	CW_LIBERTY=$(ASAP7_DIR)/lib/NLDM CW_BUILD_ROOT=$(abspath $(BUILD)) CW_BUILD_JOBS=$(JOBS) \
	PYTHONPATH=$(abspath dv/model)

gls:
	@test -x $(PYTHON) || { echo "gls: no Python at $(PYTHON); .ci/run sets up $(VENV)"; exit 1; }
	@command -v iverilog > /dev/null || { echo "gls: iverilog not found on PATH"; exit 1; }
	@command -v $(VERILATOR) > /dev/null || { echo "gls: $(VERILATOR) not found on PATH"; exit 1; }
	@command -v $(YOSYS) > /dev/null || { echo "gls: $(YOSYS) not found on PATH"; exit 1; }
	test -f $(GLS_NETLIST) || $(MAKE) synth TOP=cw_demod PARAMS="$(GLS_PARAMS)"
	@failed=""; \
	$(call gls_env,icarus) $(PYTHON) -m pytest -p no:cacheprovider $(PYTEST_FLAGS) \
	  "dv/tb/top/test_top.py::test_netlist_from_x" || failed="$$failed icarus"; \
	$(call gls_env,verilator) $(PYTHON) -m pytest -p no:cacheprovider $(PYTEST_FLAGS) \
	  "dv/tb/top/test_top.py::test_cw_demod[$(GLS_TEST)]" || failed="$$failed verilator"; \
	test -z "$$failed" || { echo "gls: failed:$$failed"; exit 1; }

# A unit past about 40,000 cells is laid out at a reduced size, by parameter (see the README)
LAYOUT_PARAMS_cw_ctrl := NUM_CHANNELS 1

# The flow's run target adds the sign-off figures (reports/7_signoff.rpt) to a finished layout
pnr: PARAMS = $(LAYOUT_PARAMS_$(UNIT))
pnr:
	@mkdir -p $(BUILD)/orfs/$(UNIT)
	$(call orfs,$(UNIT)) finish
	$(call orfs,$(UNIT)) run RUN_SCRIPT=$(abspath scripts/pnr_signoff.tcl) RUN_LOG_NAME_STEM=7_signoff

# One row per laid-out unit, failing on a missing report or an unparsed line
PNR_UNITS ?= cw_reset_sync cw_coef_ram cw_bit_out cw_out_buffer cw_agc cw_freq_acq cw_sync_loops cw_acq_seq \
	cw_freq_disc cw_interp cw_survivor cw_ingress cw_acs cw_mf_bank cw_ctrl cw_branch_metric_multiply \
	cw_branch_metric_lane cw_branch_metric_artm cw_branch_metric_pcmfm cw_branch_metric_decision

pnr-report:
	python3 scripts/pnr_report.py --orfs $(BUILD)/orfs $(foreach unit,$(PNR_UNITS),$(unit):$(or $(subst $(space),_,$(LAYOUT_PARAMS_$(unit))),base))

# Roding-CICQ checks: lint, test, elab, model and mutants

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include formal/formal.mk

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := ci

BUILD_DIR ?= build
PYTHON ?= python3
JOBS ?= $(or $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS))),$(shell nproc))
TESTS ?=
TEST_LIST ?= dv/tests.list
KNOWN_FAILURES ?= dv/known_failures.txt
# Wall-clock limits, at least four times a run's time on an idle machine
# (dv/tests.list gives the rule of the tests). Coverage, the longest check,
# took 36 minutes beside the tests on a loaded 8-core machine, so a check
# gets 90 minutes, inside the two hours that CI allows a whole run.
TEST_TIMEOUT ?= 600
CHECK_TIMEOUT ?= 5400
LOG_LIMIT_MB ?= 200

# Shipped builds
# Each size is chosen by a define that rdg_pkg reads. Full size needs none.
BUILDS ?= cicq_full cicq_layout chip_test

cicq_full.top := rdg_cicq
cicq_full.files := rtl/rdg_cicq.f
cicq_full.defines :=

cicq_layout.top := rdg_cicq
cicq_layout.files := rtl/rdg_cicq.f
cicq_layout.defines := RDG_SIZE_LAYOUT

chip_test.top := rdg_chip
chip_test.files := rtl/rdg_chip.f
chip_test.defines := RDG_SIZE_CHIPTEST

PACKAGE := rtl/common/rdg_pkg.sv
MACRO_FILES := rtl/macros.f
MACRO_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Simulator settings for the runner
export BUILD_DIR SIM_CMD SIM_BUILD_CMD SIM_DEFINE_FORMAT SIM_PARAM_FORMAT
export SIM_RANDOM_INIT_FORMAT SIM_ERROR_PATTERN

# Error lines of the linters, synthesis and the model checker
CHECK_ERROR_PATTERN := ^%(Error|Warning)|: error:|^ERROR|^Error
export CHECK_ERROR_PATTERN

# Measured times of the jobs, which order a run from a clean clone
CI_TIMES ?= .ci/times.tsv

# Jobs that hold two job slots, because each holds some 3 GB (the two-plane
# bench, with eight instances) or 5 GB (lint of the full size), which eight
# at once would not find on the 23 GB machine

RUNNER = $(PYTHON) scripts/run_tests.py --build $(BUILD_DIR) -j $(JOBS) \
	--known $(KNOWN_FAILURES) --timeout $(TEST_TIMEOUT) --check-timeout $(CHECK_TIMEOUT) \
	--log-limit-mb $(LOG_LIMIT_MB) --times $(CI_TIMES) \
	--width 'plane2_*' 2 --width lint/cicq_full 2
TEST_ARGS = --list $(TEST_LIST) $(if $(TESTS),--tests '$(TESTS)')

# Inputs that a build needs
# A size define that rdg_pkg does not read would quietly give the full size.
define need_build
for file in $(PACKAGE) $(MACRO_FILES) $($(1).files); do \
  test -f $$file || { echo "error: $$file is missing, so build $(1) cannot be read"; exit 1; }; \
done; \
for define in $($(1).defines); do \
  grep -qw $$define $(PACKAGE) || { echo "error: $(PACKAGE) does not read $$define"; exit 1; }; \
done
endef

# Lint
# Both linters run, so that one report does not hide the other. Verilator's
# lint-only run still schedules the design, and -O0 halves its time at full
# size and gives the same warnings.
define lint_cmd
$(call need_build,$(1)); \
mkdir -p $(BUILD_DIR)/lint/$(1).obj; status=0; \
verilator --lint-only -Wall -O0 --Mdir $(BUILD_DIR)/lint/$(1).obj --top-module $($(1).top) \
  $(addprefix -D,$($(1).defines)) lint/verilator.vlt -f $(MACRO_FILES) -f $($(1).files) || status=1; \
slang -f lint/slang.f --top $($(1).top) $(addprefix -D,$($(1).defines)) \
  -f $(MACRO_FILES) -f $($(1).files) || status=1; \
exit $$status
endef

# Elaboration
# The macros are black boxes with the pins of their Liberty views.
define elab_cmd
$(call need_build,$(1)); \
$(PYTHON) scripts/liberty_boxes.py --macros $(MACRO_FILES) --lib-dir $(MACRO_LIB_DIR) \
  -o $(BUILD_DIR)/elab/$(1).macros.sv && \
$(call ELAB_CMD,$($(1).top),$($(1).defines),$($(1).files),$(BUILD_DIR)/elab/$(1).macros.sv,$(BUILD_DIR)/elab/$(1).record.json)
endef

LINT_CHECKS = $(foreach build,$(BUILDS),--check lint/$(build) '$(call lint_cmd,$(build))')
ELAB_CHECKS = $(foreach build,$(BUILDS),--check elab/$(build) '$(call elab_cmd,$(build))')

.PHONY: ci ci-times lint test elab model perf perf-share mutants mutant-draw mutant-proofs check-tools clean

# Every check is a job of one runner, which starts the longest chain first:
# the coverage build, then the coverage runs and the longest tests, proofs
# and mutants (README, Building and testing).
ci:
	@rm -rf $(BUILD_DIR)/mutants/base
	@$(RUNNER) --results $(BUILD_DIR)/ci/results.json \
	  $(COVERAGE_CHECKS) $(LINT_CHECKS) $(TEST_ARGS) $(ELAB_CHECKS) $(FORMAL_CHECKS) \
	  $(call mutant_checks,$(CI_MUTANT_UNITS))

# The table of measured times from the last runs in BUILD_DIR, for example
# after a make ci on the idle machine
ci-times:
	@$(PYTHON) scripts/run_tests.py --write-times $(CI_TIMES) --build $(BUILD_DIR)

lint:
	@$(RUNNER) $(LINT_CHECKS)

test:
	@$(RUNNER) $(TEST_ARGS)

elab:
	@$(RUNNER) $(ELAB_CHECKS)

# Murphi models
# The models and their configurations are listed in model/run.sh.
model:
	@test -f model/run.sh || { echo "error: model/run.sh is missing"; exit 1; }
	@MODEL_BUILD=$(abspath $(BUILD_DIR))/model sh model/run.sh

# Full-size performance runs, outside CI
# The load points of dv/perf/perf.list run two at a time. A run passes only
# when its log ends in TEST PASSED and holds its figures. make perf-share runs
# the points of dynamic sharing in dv/perf/perf_share.list the same way, into
# a folder of its own. A full-size run holds 6 to 7 GB at its peak, and
# three at once beside other work on the 23 GB machine were ended by the
# kernel's out-of-memory killer, so the default is two.
PERF_LIST ?= dv/perf/perf.list
PERF_SHARE_LIST ?= dv/perf/perf_share.list
PERF_JOBS ?= 2
PERF_TIMEOUT ?= 7200
# PERF_WARM and PERF_WINDOW, in slots, replace the list's warm-up and window
# of every point run, for example for a long run of the throughput points.
PERF_WARM ?=
PERF_WINDOW ?=
PERF_PLUSARGS = $(if $(PERF_WARM),+warm=$(PERF_WARM)) $(if $(PERF_WINDOW),+window=$(PERF_WINDOW))

# $(1) is the list and $(2) the folder of the run
define perf_run
status=0; start=$$(date +%s); \
$(PYTHON) scripts/run_tests.py --build $(2) -j $(PERF_JOBS) --known $(KNOWN_FAILURES) \
  --timeout $(PERF_TIMEOUT) --log-limit-mb $(LOG_LIMIT_MB) --list $(1) \
  $(if $(TESTS),--tests '$(TESTS)') $(if $(strip $(PERF_PLUSARGS)),--plusargs '$(strip $(PERF_PLUSARGS))') \
  --results $(2)/results.json || status=1; \
$(PYTHON) scripts/perf_figures.py --list $(1) --logs $(2)/test \
  $(if $(TESTS),--tests '$(TESTS)') || status=1; \
echo "make $@ took $$(( $$(date +%s) - start )) s"; \
exit $$status
endef

perf:
	@$(call perf_run,$(PERF_LIST),$(BUILD_DIR)/perf)

perf-share:
	@$(call perf_run,$(PERF_SHARE_LIST),$(BUILD_DIR)/perf-share)

# Mutants
# A unit joins CI_MUTANT_UNITS once its own tests pass.
MUTANT_TABLE ?= dv/mutants.tsv
export MUTANT_TABLE
CI_MUTANT_UNITS := common,hdr_rx,dsc,ehb,mcam,qm,oarb,ecrd,icrd,fcx,csr,drain
UNITS ?=
COUNT ?=
# SINCE limits a draw to the lines added since that revision, and TEST names the
# catching test of every row drawn, for a new feature with tests of its own.
SINCE ?=
TEST ?=
# IDS, for example IDS=m056,m057, keeps only those rows of the units named.
IDS ?=
mutant_ids = $(shell awk -F'\t' -v units=',$(1),' -v ids=',$(IDS),' \
  '!/^\#/ && $$1 != "id" && index(units, "," $$2 ",") && (ids == ",," || index(ids, "," $$1 ",")) { print $$1 }' \
  $(MUTANT_TABLE) 2>/dev/null)
mutant_checks = $(foreach id,$(call mutant_ids,$(1)),--check mutant/$(id) 'scripts/mutant_run.sh $(id)')

mutants:
	@$(if $(UNITS),,echo "error: name the units, for example make mutants UNITS=common"; exit 1)
	@test -f $(MUTANT_TABLE) || { echo "error: $(MUTANT_TABLE) is missing"; exit 1; }
	@rm -rf $(BUILD_DIR)/mutants/base
	@$(RUNNER) --show-last-line $(call mutant_checks,$(UNITS))

# Coverage in Verilator
include scripts/coverage.mk

# Equivalence proofs of the mutants that no test can kill, outside CI
mutant-proofs:
	@EQY_BUILD=$(BUILD_DIR)/eqy IDS=$(IDS) bash dv/mutants/eqy/proofs.sh

mutant-draw:
	@$(if $(and $(UNITS),$(COUNT)),,echo "error: give UNITS and COUNT, for example make mutant-draw UNITS=common COUNT=4"; exit 1)
	@$(PYTHON) scripts/mutant_draw.py --table $(MUTANT_TABLE) --tests $(TEST_LIST) \
	  --units $(UNITS) --count $(COUNT) $(if $(SINCE),--since $(SINCE)) $(if $(TEST),--test $(TEST))

check-tools:
	@status=0; \
	for program in $(TOOL_PROGRAMS) verilator slang sby yosys yosys-abc yosys-smtbmc yices-smt2 $(PYTHON) shuf flock; do \
	  command -v $$program >/dev/null || { echo "error: $$program is not on PATH"; status=1; }; \
	done; \
	verilator --version 2>/dev/null | grep -Eq '^Verilator ([5-9]|[1-9][0-9])\.' \
	  || { echo "error: the verilator on PATH is older than 5.0"; status=1; }; \
	exit $$status

clean:
	rm -rf $(addprefix $(BUILD_DIR)/,ci test lint elab model perf perf-share mutant mutants formal coverage)

# Line, branch and cover-point coverage in Verilator (make coverage)

# Tests of dv/tests.list that run for coverage: the chip tests and the tests
# of the two-plane bench. They reach every cover point of the test plan and,
# together, over 98% of the lines and branches of the shipped RTL, while each
# unit testbench would be a Verilator build of its own. The full-size
# measurement runs stay out, and so do plane2_marker_crc, plane2_disable_abort
# and plane2_shaper_credit, which have not been run under Verilator's seeds
# since their stimulus was mended. A test that fails only under that seed is
# listed in the known failures by the name of its coverage run.
COVERAGE_TESTS ?= chip_regs,chip_uc_directed,chip_uc_random,chip_uc_limit1_rtt64,chip_err_crc,chip_err_disabled,\
chip_err_malformed,chip_err_ecf,chip_err_violation,chip_err_ram_single,chip_err_slot_phase,chip_reset_mid,\
chip_reset_mc,chip_mc_blocked,chip_mc_disabled,chip_uc_mc_areas,chip_wrr_commit,chip_quarter_disabled,\
class_commit,class_context_parity,drain_mode_load,drain_resize_mixed,drain_disable_mc,drain_timeout,\
drain_fence,drain_requests,drain_reset_mid,drain_mode_mc_egress,drain_enable_timing,mc_resize_fence,mc_fence_resync,\
mc_err_free_list,mc_err_egress_overflow,mc_err_pointer,review_first_strobe,shape_commit,shape_reset_mid,cover_*,\
mark_commit,mark_reset_mid,mark_disable_flush_mc,strobe_phase_1,strobe_phase_3,strobe_phase_5,strobe_phase_6,strobe_stuck_high,strobe_train,\
chip_share_lone_flow,chip_share_four_subports,chip_share_regrowth,chip_share_resize_mode_loans,chip_share_resync_loans,\
chip_share_recall_drains,chip_share_case1,chip_share_case3,chip_share_case5,chip_share_fence_reinit,chip_share_reset_mid,\
chip_share_mode_only,chip_share_recall_sparse,chip_share_mc_shape_mark,plane_*,\
plane2_switch20,plane2_idle_input,plane2_neighbours,plane2_mc_all,plane2_mode_resize,plane2_share_recall,\
plane2_strobe_phase,plane2_reset_standby,plane2_reset_old,plane2_disable_silent,plane2_fence

COVERAGE_MIN ?= 90
COVERAGE_TIMEOUT ?= 3600
COVERAGE_TEST_TIMEOUT ?= 1200
COVERAGE_EXCLUSIONS ?= dv/coverage_exclusions.txt

# RTL cover properties that the test plan names, seen from the chip testbench
COVERAGE_REQUIRED ?= rdg_chip_tb*c_*_scrub_fix

# The chip testbench holds four instances and the two-plane bench eight.
# Each would be compiled on its own, so the instance is built once as a
# library that both testbenches link, which cuts the compile of the chip
# testbench to about a third.
COVERAGE_LIBRARY ?= rdg_cicq=rtl/macros.f,rtl/rdg_cicq.f
COVERAGE_MAKE_FLAGS ?= OPT_FAST=-O1 OPT_SLOW=-O0

# The build heads the longest chain of the run, so it holds every job slot
# of the runner while it lasts.
COVERAGE_BUILD_JOBS ?= $(JOBS)

# Runs of the two-plane bench hold two job slots, as in make test
COVERAGE_WIDE_RUNS ?= plane2_*

coverage_args = --build $(BUILD_DIR)/coverage --list $(TEST_LIST) --tests "$(COVERAGE_TESTS)" \
  --known $(KNOWN_FAILURES) --run-prefix coverage/run/ --exclusions $(COVERAGE_EXCLUSIONS) --min $(COVERAGE_MIN) \
  --library $(COVERAGE_LIBRARY) --make-flags "$(COVERAGE_MAKE_FLAGS)" \
  $(foreach pattern,$(COVERAGE_REQUIRED),--require-cover "$(pattern)")

# Three steps as jobs of the test runner: the build of the library and of
# both testbenches, one run of each test, each an ordinary job after the
# build, and the merge and verdict after every run.
COVERAGE_CHECKS = --check coverage/build '$(PYTHON) scripts/coverage.py build $(coverage_args)' \
  --width coverage/build $(COVERAGE_BUILD_JOBS) \
  $(foreach pattern,$(COVERAGE_WIDE_RUNS),--width 'coverage/run/$(pattern)' 2) \
  --each "$(COVERAGE_TESTS)" coverage/run/ '$(PYTHON) scripts/coverage.py run --run {name} $(coverage_args)' \
  --each-list $(TEST_LIST) --each-timeout $(COVERAGE_TEST_TIMEOUT) \
  --after 'coverage/run/*' coverage/build \
  --check coverage '$(PYTHON) scripts/coverage.py merge $(coverage_args)' \
  --after coverage coverage/build --after coverage 'coverage/run/*'

.PHONY: coverage coverage-report

coverage:
	@$(RUNNER) --check-timeout $(COVERAGE_TIMEOUT) --show-last-line $(COVERAGE_CHECKS)

# The figures of the last run again, for example after an exclusion changed
coverage-report:
	@$(PYTHON) scripts/coverage.py report $(coverage_args)

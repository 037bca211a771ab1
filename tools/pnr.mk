# Layout with laypnr under OpenROAD-flow-scripts: make pnr, pnr_units, pnr_unit UNIT=name
# The settings and constraints of the layout are in pnr/, outside this folder.

PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_CONFIG ?= pnr/config.mk
PNR_ROUTER ?= $(shell command -v laypnr)
PNR_CORES ?= $(shell nproc)
PNR_TIMEOUT ?= 10800
PNR_UNIT_TIMEOUT ?= 3600

# The flow's synthesis step only copies our netlist, so every stage from the
# floorplan on runs in the router. Before the fillers, the router repairs
# timing on the extracted wires of the routed design (pnr_route_repair.tcl).
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=. FLOW_VARIANT=base \
  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) \
  PRE_FILLCELL_TCL=$(abspath tools/pnr_route_repair.tcl)

# Runs at the layout size
# cicq_layout is the whole instance. The units are synthesized again at the
# layout size under names of their own, so a full-size run is never laid out.
# The queue manager is laid out as one bank and its occupancy lookup; the
# whole of it (qm) runs only by name. The split link is the one block of the
# RTL outside the instance (PNR_OUTSIDE).
PNR_OUTSIDE ?= split_link
PNR_UNITS ?= oarb ecrd hdr_rx dsc ehb icrd fcx csr mcam drain qm_bank qm $(PNR_OUTSIDE)

$(foreach unit,$(sort $(PNR_UNITS) $(PNR_OUTSIDE)), \
  $(eval syn.$(unit)_layout.top := $(syn.$(unit).top)) \
  $(eval syn.$(unit)_layout.files := $(syn.$(unit).files)) \
  $(eval syn.$(unit)_layout.defines := $(filter-out RDG_SIZE_%,$(syn.$(unit).defines)) RDG_SIZE_LAYOUT))

# Parts without a synthesis run of their own at full size
syn.slot_timer_layout.top := rdg_slot_timer
syn.slot_timer_layout.files := $(SYNTH_UNIT_PREFIX) -f rtl/arrival_units.f
syn.slot_timer_layout.defines := RDG_SIZE_LAYOUT
syn.qm_occupancy_layout.top := rdg_qm_occupancy
syn.qm_occupancy_layout.files := $(SYNTH_UNIT_PREFIX) -f rtl/qm.f
syn.qm_occupancy_layout.defines := RDG_SIZE_LAYOUT

# Netlists that are laid out or simulated keep the polarity of every
# register and leave the stages that guide the equivalence checker.
PNR_SYNTH_RUNS := cicq_layout cicq_chiptest $(addsuffix _layout,$(PNR_UNITS) qm_occupancy slot_timer)
$(foreach run,$(PNR_SYNTH_RUNS), \
  $(eval syn.$(run).options = same_polarity=1 stages=$(SYNTH_DIR)/$(run)/stages))

# One instance at the chip-test size, for the gate-level chip test
syn.cicq_chiptest.top := rdg_cicq
syn.cicq_chiptest.files := -f rtl/rdg_cicq.f
syn.cicq_chiptest.defines := RDG_SIZE_CHIPTEST
syn.cicq_chiptest.timeout := $(SYNTH_TOP_TIMEOUT)

# One layout run: $(1) is the synthesis run whose netlist is laid out
# A run without a netlist leaves exit code 1 in its cleared folder, so the
# runs after it still go and the table shows it as failed.
define pnr_run
run=$(PNR_DIR)/$(1); netlist=$(abspath $(SYNTH_DIR)/$(1)/$(syn.$(1).top).v); \
rm -rf $$run && mkdir -p $$run; \
if [ ! -s $$netlist ]; then \
  echo "error: no netlist $$netlist, synthesis of $(1) did not finish"; echo 1 >$$run/exit_code; \
else \
  echo "layout of $(1) ($(syn.$(1).top), $$(free -g | awk '/^Mem/ { print $$7 }') GB free)"; \
  ( cd $$run && /usr/bin/time -v -o time.txt timeout --kill-after=60 $(or $(pnr.$(1).timeout),$(PNR_UNIT_TIMEOUT)) \
      $(PNR_FLOW) DESIGN_NAME=$(syn.$(1).top) DESIGN_NICKNAME=$(1) SYNTH_NETLIST_FILES=$$netlist finish \
      >flow.log 2>&1 ); \
  status=$$?; echo $$status >$$run/exit_code; \
  [ $$status -eq 0 ] || { echo "error: layout of $(1) ended with exit code $$status, see $$run/flow.log"; tail -n 5 $$run/flow.log; }; \
fi
endef

define pnr_check_tools
command -v laypnr >/dev/null || { echo "error: laypnr is not on PATH"; exit 1; }; \
test -f "$(FLOW_HOME)/Makefile" || { echo "error: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
endef

pnr.cicq_layout.timeout := $(PNR_TIMEOUT)
pnr.qm_layout.timeout := $(PNR_TIMEOUT)

# Equivalence of the routed netlist with its RTL
# The checker refuses inputs in its working folder and paths through links,
# so the job runs in the real folder with its inputs one folder below. The
# stages of synthesis guide the search. Only exit 0 is a pass.
EQUIV_TIMEOUT ?= 3600
EQUIV_THREADS ?= 4
# The routed ingress credit manager, some 450,000 cells, had no answer after 17 minutes
# of one thread, so it gets threads and two hours.
pnr.icrd_layout.equiv_timeout := 7200
EQUIV_LIBS = $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)
quoted_list = [$(subst $(eval) ,$(comma) ,$(foreach word,$(1),'$(word)'))]
comma := ,

define pnr_equiv
work=$$(realpath -m $(PNR_DIR)/$(1)/equiv); \
netlist=$$(ls $(PNR_DIR)/$(1)/results/*/$(1)/base/6_final.v 2>/dev/null); \
rm -rf $$work && mkdir -p $$work/in && \
if [ ! -s "$$netlist" ] || [ ! -d $(SYNTH_DIR)/$(1)/stages ]; then \
  echo "FAIL equivalence of $(1): no routed netlist or no synthesis stages"; echo 5 >$$work/exit_code; \
else \
  cp $$netlist $$work/in/net.v && cp -r $(SYNTH_DIR)/$(1)/stages $$work/in/stages && \
  gatesyn ref --top $(syn.$(1).top) $(addprefix --lib ,$(EQUIV_LIBS)) $(addprefix -D,$(syn.$(1).defines)) \
    $(addprefix --blackbox ,$(pnr.$(1).boxes)) --findings $$work/in/findings.txt -o $$work/in/ref.v \
    $(syn.$(1).files) >$$work/ref.log 2>&1 && \
  { echo "input_paths:"; \
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(syn.$(1).top)'"; \
    echo "verilog_design2_top: '$(syn.$(1).top)'"; \
    echo "liberty_files: $(call quoted_list,$(EQUIV_LIBS))"; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk_i']"; \
    echo "hints: ['in/stages']"; \
    echo "report_json: 'report.json'"; \
    echo "log_file: 'eqcheck.log'"; \
    echo "threads: $(EQUIV_THREADS)"; \
    echo "budget_wall_s: $(or $(pnr.$(1).equiv_timeout),$(EQUIV_TIMEOUT))"; } >$$work/job.yaml && \
  ( cd $$work && timeout --kill-after=60 $$(( $(or $(pnr.$(1).equiv_timeout),$(EQUIV_TIMEOUT)) + 300 )) \
      eqcheck --config job.yaml >eqcheck.out 2>&1 ); \
  status=$$?; echo $$status >$$work/exit_code; \
  if [ $$status -eq 0 ]; then echo "PASS equivalence of $(1)"; \
  else echo "FAIL equivalence of $(1): exit code $$status, see $$work"; grep -m 1 'Verdict' $$work/eqcheck.out; fi; \
fi
endef

.PHONY: pnr pnr_units pnr_unit pnr_synth pnr_equiv pnr_figures pnr_finish

# Synthesis at the layout size, then the layout, its figures and equivalence:
# the whole instance, and each block of the RTL outside it. Every run goes to
# its end before the table, which fails the target if any run fails or misses.
PNR_SYNTH ?= 1
PNR_WHOLE := cicq_layout $(addsuffix _layout,$(PNR_OUTSIDE))

pnr:
	@$(pnr_check_tools); $(synth_check_tools)
	@$(foreach run,$(PNR_WHOLE), \
	  $(if $(filter 1,$(PNR_SYNTH)),$(call synth_run,$(run));) \
	  $(call pnr_run,$(run)); $(call pnr_equiv,$(run));) true
	@$(PYTHON) scripts/pnr_figures.py --table $(PNR_DIR)/layout.tsv \
	  $(foreach run,$(PNR_WHOLE),--run $(run):$(PNR_DIR)/$(run) --equiv $(run):$(PNR_DIR)/$(run)/equiv)

# The same, unit by unit
PNR_LAYOUT_UNITS ?= $(filter-out qm,$(PNR_UNITS)) qm_occupancy slot_timer

pnr_units:
	@$(pnr_check_tools); $(synth_check_tools)
	@$(foreach unit,$(PNR_LAYOUT_UNITS), \
	  $(if $(filter 1,$(PNR_SYNTH)),$(call synth_run,$(unit)_layout);) \
	  $(call pnr_run,$(unit)_layout); $(call pnr_equiv,$(unit)_layout);) true
	@$(PYTHON) scripts/pnr_figures.py --table $(PNR_DIR)/units.tsv \
	  $(foreach unit,$(PNR_LAYOUT_UNITS),--run $(unit)_layout:$(PNR_DIR)/$(unit)_layout) \
	  $(foreach unit,$(PNR_LAYOUT_UNITS),--equiv $(unit)_layout:$(PNR_DIR)/$(unit)_layout/equiv)

pnr_unit:
	@$(if $(filter $(UNIT),$(PNR_LAYOUT_UNITS) qm),,echo "error: UNIT must be one of: $(PNR_LAYOUT_UNITS) qm"; exit 1)
	@$(pnr_check_tools); $(synth_check_tools)
	@$(if $(filter 1,$(PNR_SYNTH)),$(call synth_run,$(UNIT)_layout))
	@$(call pnr_run,$(UNIT)_layout); $(call pnr_equiv,$(UNIT)_layout)
	@$(PYTHON) scripts/pnr_figures.py --run $(UNIT)_layout:$(PNR_DIR)/$(UNIT)_layout \
	  --equiv $(UNIT)_layout:$(PNR_DIR)/$(UNIT)_layout/equiv

# The last two steps of a run whose make was cut after routing: the final
# report (extraction, figures, netlist) and the GDS merge, from the routed
# design that the run left. The flow's make would redo every stage.
pnr_finish:
	@$(if $(filter $(RUN),$(PNR_SYNTH_RUNS)),,echo "error: RUN must be one of: $(PNR_SYNTH_RUNS)"; exit 1)
	@run=$(PNR_DIR)/$(RUN); \
	test -s $$run/results/asap7/$(RUN)/base/6_1_fill.odb || { echo "error: $$run has no routed design"; exit 1; }; \
	( cd $$run && timeout --kill-after=60 $(or $(pnr.$(RUN).timeout),$(PNR_UNIT_TIMEOUT)) \
	    $(PNR_FLOW) DESIGN_NAME=$(syn.$(RUN).top) DESIGN_NICKNAME=$(RUN) \
	    SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(RUN)/$(syn.$(RUN).top).v) do-6_report do-gds \
	    >>flow.log 2>&1 ); \
	status=$$?; echo $$status >$$run/exit_code; \
	[ $$status -eq 0 ] || { echo "error: the last steps of $(RUN) ended with exit code $$status, see $$run/flow.log"; exit 1; }
	@$(call pnr_equiv,$(RUN))

# Figures of the unit runs laid out before, without running them again
pnr_figures:
	@$(PYTHON) scripts/pnr_figures.py --table $(PNR_DIR)/units.tsv \
	  $(foreach unit,$(PNR_LAYOUT_UNITS),--run $(unit)_layout:$(PNR_DIR)/$(unit)_layout) \
	  $(foreach unit,$(PNR_LAYOUT_UNITS),--equiv $(unit)_layout:$(PNR_DIR)/$(unit)_layout/equiv)

# Equivalence alone, of a run laid out before
pnr_equiv:
	@$(call pnr_equiv,$(RUN)); [ "$$(cat $(PNR_DIR)/$(RUN)/equiv/exit_code)" = 0 ]

# One synthesis run of this file by name, for a re-run alone
pnr_synth:
	@$(if $(filter $(RUN),$(PNR_SYNTH_RUNS)),,echo "error: RUN must be one of: $(PNR_SYNTH_RUNS)"; exit 1)
	@$(synth_check_tools)
	@$(call synth_run,$(RUN)); $(call synth_table,$(RUN),pnr_$(RUN))

# Gate-level simulation
# Four netlist instances at the chip-test size under the chip testbench, with
# the platform's cell models and without their timing. The file list is the
# chip test's own with the RTL of the chip top's instances swapped for the
# netlist, so the two stay alike. Both runs start from x: a random start
# state (the RTL entry's) runs as a trial at plain pace, and took 50 minutes
# to reach the first slot of the chip test.
GATE_DIR ?= $(BUILD_DIR)/gate
GATE_SYNTH ?= 1
GATE_TEST ?= chip_uc_perm_rtt2
GATE_SEED ?= 16
GATE_TIMEOUT ?= 3600
GATE_THREADS ?= $(SIM_THREADS)
GATE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM = poppy sim -nospecify --threads $(GATE_THREADS) --stop-after-errors 20 -f $(GATE_DIR)/chip_gate.f

# $(1) name, $(2) top and options
define gate_run
echo "gate-level $(1)"; \
timeout --kill-after=30 $(GATE_TIMEOUT) $(GATE_SIM) $(2) >$(GATE_DIR)/$(1).log 2>&1; status=$$?; \
if [ $$status -ne 0 ]; then echo "FAIL $(1): exit code $$status, see $(GATE_DIR)/$(1).log"; failed=1; \
elif grep -Eq '$(SIM_ERROR_PATTERN)' $(GATE_DIR)/$(1).log; then echo "FAIL $(1): errors in $(GATE_DIR)/$(1).log"; failed=1; \
elif ! grep -q '^TEST PASSED' $(GATE_DIR)/$(1).log; then echo "FAIL $(1): no TEST PASSED in $(GATE_DIR)/$(1).log"; failed=1; \
else echo "PASS $(1)"; fi
endef

.PHONY: gate

gate:
	@$(synth_check_tools); command -v poppy >/dev/null || { echo "error: poppy is not on PATH"; exit 1; }
	@$(if $(filter 1,$(GATE_SYNTH)),$(call synth_run,cicq_chiptest))
	@netlist=$(SYNTH_DIR)/cicq_chiptest/rdg_cicq.v; \
	test -s $$netlist || { echo "error: no netlist $$netlist"; exit 1; }; \
	for model in $(GATE_CELL_MODELS); do test -f $$model || { echo "error: cell model $$model is missing"; exit 1; }; done; \
	rm -rf $(GATE_DIR) && mkdir -p $(GATE_DIR) && \
	grep -qx -- '-f rtl/rdg_chip.f' dv/chip.f || { echo "error: dv/chip.f no longer reads rtl/rdg_chip.f"; exit 1; }; \
	sed 's|^-f rtl/rdg_chip.f$$|rtl/common/rdg_pkg.sv\nrtl/top/rdg_chip.sv|' dv/chip.f >$(GATE_DIR)/chip_gate.f && \
	{ echo $$netlist; for model in $(GATE_CELL_MODELS); do echo "-v $$model"; done; \
	  echo dv/gate/rdg_gate_reset_tb.sv; } >>$(GATE_DIR)/chip_gate.f; \
	failed=0; \
	$(call gate_run,reset_from_x,--top rdg_gate_reset_tb --seed 1); \
	$(call gate_run,$(GATE_TEST),--top rdg_chip_tb --seed $(GATE_SEED) +test=$(GATE_TEST)); \
	exit $$failed

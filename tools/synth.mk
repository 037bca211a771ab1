# Synthesis with gatesyn at the slow corner: make synth, synth_layout, synth_units, synth_unit UNIT=name
# synth_units runs the units of SYNTH_UNITS one after another; SYNTH_LARGE_UNITS and
# SYNTH_NAMED_UNITS run only by name.

SHELL := bash
BUILD_DIR ?= build
PYTHON ?= python3

SYNTH_DIR ?= $(BUILD_DIR)/syn
SYNTH_SDC ?= syn/rdg_cicq.sdc
SYNTH_THREADS ?= $(shell nproc)
SYNTH_UNIT_TIMEOUT ?= 1200
SYNTH_TOP_TIMEOUT ?= 5400
SYNTH_RESETS ?= rst_ni
# 1: keep the module borders and report the cells of each module (cells_by_module.txt)
SYNTH_BY_MODULE ?= 0

# Slow corner of the ASAP7 platform, RVT cells, as the flow's config.mk picks them
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS ?= $(addprefix $(SYNTH_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS ?= $(addprefix $(SYNTH_LIB_DIR)/, \
  fakeregfile_128x64.lib fakeregfile_64x64.lib fakeregfile_32x46.lib)
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Runs: top module, sources in reading order, size defines
SYNTH_UNIT_PREFIX := rtl/common/rdg_pkg.sv -f rtl/common.f

syn.qm_bank.top := rdg_qm_bank
syn.qm_bank.files := $(SYNTH_UNIT_PREFIX) -f rtl/qm.f
syn.oarb.top := rdg_oarb
syn.oarb.files := $(SYNTH_UNIT_PREFIX) -f rtl/departure_units.f
syn.ecrd.top := rdg_ecrd
syn.ecrd.files := $(SYNTH_UNIT_PREFIX) -f rtl/departure_units.f
syn.hdr_rx.top := rdg_hdr_rx
syn.hdr_rx.files := $(SYNTH_UNIT_PREFIX) -f rtl/arrival_units.f
syn.dsc.top := rdg_dsc
syn.dsc.files := $(SYNTH_UNIT_PREFIX) -f rtl/arrival_units.f
syn.ehb.top := rdg_ehb
syn.ehb.files := $(SYNTH_UNIT_PREFIX) -f rtl/arrival_units.f
syn.icrd.top := rdg_icrd
syn.icrd.files := $(SYNTH_UNIT_PREFIX) -f rtl/credit_units.f
syn.fcx.top := rdg_fcx
syn.fcx.files := $(SYNTH_UNIT_PREFIX) -f rtl/credit_units.f
syn.csr.top := rdg_csr
syn.csr.files := $(SYNTH_UNIT_PREFIX) -f rtl/credit_units.f
syn.mcam.top := rdg_mcam
syn.mcam.files := $(SYNTH_UNIT_PREFIX) -f rtl/mcam.f
syn.drain.top := rdg_drain
syn.drain.files := $(SYNTH_UNIT_PREFIX) rtl/icrd/rdg_icrd_pkg.sv -f rtl/drain.f

# The split link of the split build, at the split build's full size. No top
# holds it yet (known issues, Features not yet built).
syn.split_link.top := rdg_split_link
syn.split_link.files := $(SYNTH_UNIT_PREFIX) -f rtl/split_units.f
syn.split_link.defines := RDG_SPLIT

# The recall picker sits in the queue manager outside the banks.
syn.qm_recall.top := rdg_qm_recall
syn.qm_recall.files := $(SYNTH_UNIT_PREFIX) -f rtl/qm.f

# The whole queue manager holds 256 banks, about 1.8 million cells.
syn.qm.top := rdg_qm
syn.qm.files := $(SYNTH_UNIT_PREFIX) -f rtl/qm.f
syn.qm.timeout := $(SYNTH_TOP_TIMEOUT)

# The queue manager with its bank built once and kept, as in the full instance,
# for the paths that end at the bank ports
syn.qm_kept.top := rdg_qm
syn.qm_kept.files := $(SYNTH_UNIT_PREFIX) -f rtl/qm.f
syn.qm_kept.timeout := $(SYNTH_TOP_TIMEOUT)
syn.qm_kept.options := keep=rdg_qm_bank

# The slot timer sits in the instance top, outside every unit.
syn.slot_timer.top := rdg_slot_timer
syn.slot_timer.files := $(SYNTH_UNIT_PREFIX) rtl/hdr_rx/rdg_slot_timer.sv

syn.cicq.top := rdg_cicq
syn.cicq.files := -f rtl/rdg_cicq.f
syn.cicq.timeout := $(SYNTH_TOP_TIMEOUT)
# Flat, the full instance with sharing outgrew 23 GB, so its 256 queue banks
# are one kept module, built once.
syn.cicq.options := keep=rdg_qm_bank
syn.cicq_layout.top := rdg_cicq
syn.cicq_layout.files := -f rtl/rdg_cicq.f
syn.cicq_layout.defines := RDG_SIZE_LAYOUT
syn.cicq_layout.timeout := $(SYNTH_TOP_TIMEOUT)

SYNTH_UNITS ?= qm_bank oarb ecrd hdr_rx icrd fcx csr dsc ehb mcam drain split_link
SYNTH_LARGE_UNITS ?= qm
SYNTH_NAMED_UNITS ?= qm_recall qm_kept slot_timer

# One run
# The folder is cleared first, so a report of an earlier run never stands in
# for one that failed. gatesyn's run record tells a finished run from a cut one.
define synth_run
run=$(SYNTH_DIR)/$(1); \
rm -rf $$run && mkdir -p $$run && \
echo "synthesis of $(1) ($(syn.$(1).top)$(if $(syn.$(1).defines), $(syn.$(1).defines)))" && \
timeout --kill-after=30 $(or $(syn.$(1).timeout),$(SYNTH_UNIT_TIMEOUT)) \
  gatesyn --run-record $$run/run.json tools/synth.tcl \
  top=$(syn.$(1).top) \
  'files=$(syn.$(1).files)' \
  'defines=$(syn.$(1).defines)' \
  'libs=$(SYNTH_LIBS)' \
  'macro_libs=$(SYNTH_MACRO_LIBS)' \
  'dont_use=$(SYNTH_DONT_USE)' \
  'resets=$(SYNTH_RESETS)' \
  sdc=$(SYNTH_SDC) \
  out=$$run \
  threads=$(SYNTH_THREADS) \
  by_module=$(SYNTH_BY_MODULE) \
  $(syn.$(1).options) \
  >$$run/synth.log 2>&1; \
status=$$?; echo $$status >$$run/exit_code; \
[ $$status -eq 124 ] && echo "error: synthesis of $(1) timed out after $(or $(syn.$(1).timeout),$(SYNTH_UNIT_TIMEOUT)) s" >>$$run/synth.log; \
[ $$status -eq 0 ] || { echo "error: synthesis of $(1) ended with exit code $$status, see $$run/synth.log"; grep -m 5 -E '^ERROR|error:' $$run/synth.log; }
endef

# The size column joins a run's defines with +.
synth_empty :=
synth_space := $(synth_empty) $(synth_empty)
synth_size = $(or $(subst $(synth_space),+,$(strip $(syn.$(1).defines))),full)
synth_table = $(PYTHON) tools/synth_summary.py --table $(SYNTH_DIR)/$(2).tsv \
  $(foreach run,$(1),--run $(run):$(syn.$(run).top):$(call synth_size,$(run)):$(SYNTH_DIR)/$(run))

define synth_check_tools
case "$(abspath $(SYNTH_DIR))" in $(abspath syn)|$(abspath syn)/*) echo "error: SYNTH_DIR must not be the constraints folder syn/"; exit 1;; esac; \
command -v gatesyn >/dev/null || { echo "error: gatesyn is not on PATH"; exit 1; }; \
test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set, so the ASAP7 Liberty files cannot be found"; exit 1; }
endef

.PHONY: synth synth_layout synth_units synth_unit

synth:
	@$(synth_check_tools)
	@$(call synth_run,cicq); $(call synth_table,cicq,top)

synth_layout:
	@$(synth_check_tools)
	@$(call synth_run,cicq_layout); $(call synth_table,cicq_layout,top_layout)

synth_units:
	@$(synth_check_tools)
	@$(foreach unit,$(SYNTH_UNITS),$(call synth_run,$(unit));) \
	$(call synth_table,$(SYNTH_UNITS),units)

synth_unit:
	@$(if $(filter $(UNIT),$(SYNTH_UNITS) $(SYNTH_LARGE_UNITS) $(SYNTH_NAMED_UNITS)),,echo "error: UNIT must be one of: $(SYNTH_UNITS) $(SYNTH_LARGE_UNITS) $(SYNTH_NAMED_UNITS)"; exit 1)
	@$(synth_check_tools)
	@$(call synth_run,$(UNIT)); failed=0; $(call synth_table,$(UNIT),unit_$(UNIT)) || failed=1; \
	$(if $(filter 1,$(SYNTH_BY_MODULE)),$(PYTHON) tools/synth_modules.py $(SYNTH_DIR)/$(UNIT)/cells_by_module.txt \
	  --top $(syn.$(UNIT).top) --table $(SYNTH_DIR)/unit_$(UNIT)_modules.tsv || failed=1;) exit $$failed

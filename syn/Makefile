SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT  := $(abspath ..)
BUILD ?= build
OUT   := $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(BUILD))/synth

# Job count and flow threads come from the machine. A layout job is given about 10 GB of
# memory, because detailed route of a unit of 30,000 to 40,000 cells peaked at 15 GB.
NPROC     := $(shell nproc)
MEM_GB    := $(shell awk '/^MemTotal/ { print int($$2 / 1048576) }' /proc/meminfo)
ifeq ($(origin PNR_JOBS),undefined)
PNR_JOBS := $(shell j=$$(( $(NPROC) / 2 )); m=$$(( $(MEM_GB) / 10 )); \
              [ $$m -lt $$j ] && j=$$m; [ $$j -lt 1 ] && j=1; echo $$j)
endif
ifeq ($(origin NUM_CORES),undefined)
NUM_CORES := $(shell c=$$(( $(NPROC) / $(PNR_JOBS) )); [ $$c -lt 1 ] && c=1; echo $$c)
endif
export NUM_CORES
export TMPDIR := /tmp

# Synthesized and timed blocks (make synth): both default builds, or one block chosen by
# SYNTH_TOP and SYNTH_BUILD
SYNTH_BLOCKS ?= dz_l1_build:0 dz_l2_build:1
ifdef SYNTH_TOP
SYNTH_BLOCKS := $(SYNTH_TOP):$(or $(SYNTH_BUILD),0)
endif

# Laid-out blocks (make pnr). Both default builds are past 40,000 cells, so they are laid
# out unit by unit, and doc/timing.rst lists what each unit reached. Units past 40,000
# cells (PNR_LARGE) run after the others, one at a time with every core, to keep within memory.
PNR_BUILD ?= 0
PNR_STAGE ?= finish

# Every unit instance of the two default builds, each as the top of its own run. A name is
# the module itself where its defaults are the instance's parameters, and otherwise its
# wrapper in syn/wrap. Two instances with the same parameters share one run (the L1 tag
# copies, the L2 release buffers), and the L2 inner ports differ only in their index.
# For example, make pnr PNR_UNITS='$(UNITS_L2)' lays out the L2 alone.
UNITS_L1 = dz_apb_regs_build dz_pipe_core_if_build dz_tag_array dz_tag_plru dz_data_array \
           dz_mshr_file dz_evict_buffer dz_ace_bypass_build dz_ace_master_build dz_snoop_build \
           dz_pipe_replay dz_smb_buffer dz_pipe_load dz_amo_unit_build dz_maint_engine_build \
           dz_data_scrub_build dz_pf_stride dz_pipe_main
UNITS_L2 = dz_apb_regs_l2_build dz_tag_array_l2_build dz_tag_plru_l2_build \
           dz_data_array_l2_build dz_inner_uncached_l2_build dz_inner_cbo_l2_build \
           dz_mshr_file_l2_build dz_evict_buffer_l2_build dz_ace_bypass_l2_build \
           dz_ace_master_l2_build dz_snoop_l2_build dz_inner_port0_l2_build \
           dz_inner_port1_l2_build dz_inner_release_l2_build dz_inner_probe_l2_build \
           dz_pipe_l2_replay_build dz_data_scrub_l2_build dz_pipe_l2_flush dz_pf_stride_l2_build \
           dz_pipe_l2_main_build
PNR_UNITS ?= $(UNITS_L1) $(UNITS_L2)
PNR_LARGE ?= dz_data_array dz_data_array_l2_build dz_inner_probe_l2_build \
             dz_pipe_l2_main_build dz_evict_buffer_l2_build

# The flow's own make runs serially and stops at its first error, whatever jobs and -k the
# layout jobs run with, because its steps are not safe to run in parallel
FLOW = $(MAKE) --no-print-directory -j 1 -S -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(OUT) DZ_ROOT=$(ROOT) \
  DZ_TOP=$(1) DZ_BUILD=$(2)

NICKNAME = $(1)$(if $(filter dz_l1_build dz_l2_build,$(1)),_b$(2))
REPORTS  = $(OUT)/reports/asap7/$(call NICKNAME,$(1),$(2))/base

need = command -v $(1) >/dev/null || { echo "error: $(1) is not on PATH" >&2; exit 1; }

.PHONY: synth timing pnr pnr-report wrap lint-wrap clean check-flow

check-flow:
	@[ -n "$${FLOW_HOME:-}" ] && [ -f "$${FLOW_HOME}/Makefile" ] || \
	  { echo "error: FLOW_HOME does not point to the OpenROAD flow" >&2; exit 1; }
	@$(call need,yosys); $(call need,openroad)

# SYNTHESIS AND TIMING
# Each block is synthesized and timed, and the run fails on negative setup slack at WC or
# hold slack at BC after the resizer's buffering (syn/synth_report.py)
synth: check-flow
	@for block in $(SYNTH_BLOCKS); do \
	  top=$${block%%:*}; build=$${block##*:}; \
	  $(call FLOW,$$top,$$build) synth; \
	  $(MAKE) --no-print-directory timing SYNTH_TOP=$$top SYNTH_BUILD=$$build; \
	done
	python3 $(ROOT)/syn/synth_report.py $(OUT) $(foreach b,$(SYNTH_BLOCKS),$(call NICKNAME,$(word 1,$(subst :, ,$(b))),$(word 2,$(subst :, ,$(b)))))

timing:
	$(call FLOW,$(SYNTH_TOP),$(SYNTH_BUILD)) run RUN_SCRIPT=$(ROOT)/syn/timing.tcl \
	  RUN_LOG_NAME_STEM=1_3_synth_timing
	@cat $(call REPORTS,$(SYNTH_TOP),$(SYNTH_BUILD))/synth_summary.txt

# LAYOUT
# Every unit runs in a job of its own with its log in pnr-logs, and a unit whose flow stops
# leaves no route summary, so the report fails it. PNR_STAGE=gp stops after global placement
# and times the unit with wires estimated from placement.
PNR_SMALL = $(filter-out $(PNR_LARGE),$(PNR_UNITS))
PNR_BIG   = $(filter $(PNR_LARGE),$(PNR_UNITS))
PNR_LOGS  = $(OUT)/pnr-logs

pnr: check-flow
	@mkdir -p $(PNR_LOGS)
	@echo "pnr: $(words $(PNR_SMALL)) units in $(PNR_JOBS) jobs of $(NUM_CORES) threads, then $(words $(PNR_BIG)) large units one at a time"
	-@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_SMALL))
	-@$(MAKE) --no-print-directory -k -j 1 NUM_CORES=$(NPROC) $(addprefix pnr-unit-,$(PNR_BIG))
	@if [ "$(PNR_STAGE)" = finish ]; then python3 $(ROOT)/syn/pnr_report.py $(OUT) $(PNR_UNITS); \
	 else for unit in $(PNR_UNITS); do cat $(PNR_LOGS)/$$unit.status; \
	   cat $(OUT)/reports/asap7/$$unit/base/place_gp_summary.txt 2>/dev/null || true; done; \
	   ! grep -L '^passed' $(addsuffix .status,$(addprefix $(PNR_LOGS)/,$(PNR_UNITS))) | grep -q .; fi

pnr-unit-%:
	@unit=$*; log=$(PNR_LOGS)/$$unit.log; reports=$(OUT)/reports/asap7/$$unit/base; \
	rm -f $$reports/route_summary.txt $$reports/place_gp_summary.txt $(PNR_LOGS)/$$unit.status; \
	echo "pnr $$unit $(PNR_STAGE) started $$(date +%H:%M)"; \
	if { if [ "$(PNR_STAGE)" = gp ]; then \
	       $(call FLOW,$$unit,$(PNR_BUILD)) $(OUT)/results/asap7/$$unit/base/3_3_place_gp.odb && \
	       $(call FLOW,$$unit,$(PNR_BUILD)) run RUN_SCRIPT=$(ROOT)/syn/place_timing.tcl \
	         RUN_LOG_NAME_STEM=3_3_place_gp_timing && \
	       cat $$reports/place_gp_summary.txt; \
	     else \
	       $(call FLOW,$$unit,$(PNR_BUILD)) $(PNR_STAGE) && \
	       { [ "$(PNR_STAGE)" != finish ] || $(call FLOW,$$unit,$(PNR_BUILD)) run \
	           RUN_SCRIPT=$(ROOT)/syn/route_timing.tcl RUN_LOG_NAME_STEM=6_route_timing; }; \
	     fi; } > $$log 2>&1; then \
	  echo "passed $$unit" > $(PNR_LOGS)/$$unit.status; echo "pnr $$unit done $$(date +%H:%M)"; \
	else \
	  echo "failed $$unit (flow stopped, see $$log)" > $(PNR_LOGS)/$$unit.status; \
	  echo "pnr $$unit: flow stopped $$(date +%H:%M), see $$log" >&2; exit 1; \
	fi

# Figures of units already routed, without running the flow
pnr-report:
	python3 $(ROOT)/syn/pnr_report.py $(OUT) $(PNR_UNITS)

# WRAPPERS
# Writes every generated wrapper again, after a unit's ports or its instance change
wrap:
	python3 $(ROOT)/syn/wrap/make_wrap.py --all

# Each wrapper elaborates in its variant's file list, under the lint flags of the tops
WRAP_INCLUDES = -I$(ROOT)/rtl/include -I$(ROOT)/rtl/prim
WRAP_WAIVERS  = $(ROOT)/rtl/lint/verilator.vlt $(ROOT)/syn/wrap/verilator.vlt

lint-wrap:
	@$(call need,verilator); $(call need,slang)
	@set -e; cd $(ROOT); for file in syn/wrap/*.sv; do \
	  top=$$(basename $$file .sv); \
	  case $$top in *_l2_*) list=rtl/dz_l2_cache.f ;; *) list=rtl/dz_l1_cache.f ;; esac; \
	  echo "lint $$top"; \
	  verilator --lint-only --quiet -Wall $(WRAP_INCLUDES) $(WRAP_WAIVERS) -f $$list $$file \
	    --top-module $$top; \
	  slang -q -Werror $(WRAP_INCLUDES) -f $$list $$file --top $$top; \
	done

clean:
	rm -rf $(OUT)

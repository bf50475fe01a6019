SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT  := $(abspath ..)
BUILD ?= build
OUT   := $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(BUILD))/synth

# The flow runs at most four jobs, because the machine is shared with the test builds
NPROC     := $(shell nproc)
NUM_CORES ?= $(shell n=$(NPROC); echo $$(( n < 4 ? n : 4 )))
export NUM_CORES
export TMPDIR := /tmp

# Synthesized and timed block (make synth)
SYNTH_TOP   ?= dz_l1_build
SYNTH_BUILD ?= 0

# Laid-out blocks (make pnr). The L1 is past 40,000 cells, so it is laid out unit by unit
# at the default build, and doc/timing.rst lists what each unit reached.
PNR_UNITS ?= dz_mshr_file dz_evict_buffer dz_pipe_replay dz_pipe_main dz_pipe_load \
             dz_tag_array dz_smb_buffer
PNR_BUILD ?= 0
PNR_STAGE ?= finish

# Every unit instance of the two default builds, each as the top of its own run. A name is
# the module itself where its defaults are the instance's parameters, and otherwise its
# wrapper in syn/wrap. Two instances with the same parameters share one run (the L1 tag
# copies, the L2 release buffers), and the L2 inner ports differ only in their index.
# For example, make pnr PNR_UNITS='$(UNITS_L2)'.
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

FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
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
synth: check-flow
	$(call FLOW,$(SYNTH_TOP),$(SYNTH_BUILD)) synth
	$(MAKE) --no-print-directory timing

timing:
	$(call FLOW,$(SYNTH_TOP),$(SYNTH_BUILD)) run RUN_SCRIPT=$(ROOT)/syn/timing.tcl \
	  RUN_LOG_NAME_STEM=1_3_synth_timing
	@cat $(call REPORTS,$(SYNTH_TOP),$(SYNTH_BUILD))/synth_summary.txt

# LAYOUT
# PNR_STAGE=gp stops after global placement and times it with wires estimated from placement
pnr: check-flow
	@set -e; for unit in $(PNR_UNITS); do \
	  echo "pnr $$unit $(PNR_STAGE)"; \
	  if [ "$(PNR_STAGE)" = gp ]; then \
	    $(call FLOW,$$unit,$(PNR_BUILD)) $(OUT)/results/asap7/$$unit/base/3_3_place_gp.odb; \
	    $(call FLOW,$$unit,$(PNR_BUILD)) run RUN_SCRIPT=$(ROOT)/syn/place_timing.tcl \
	      RUN_LOG_NAME_STEM=3_3_place_gp_timing; \
	    cat $(OUT)/reports/asap7/$$unit/base/place_gp_summary.txt; \
	  else \
	    $(call FLOW,$$unit,$(PNR_BUILD)) $(PNR_STAGE); \
	  fi; \
	  if [ "$(PNR_STAGE)" = finish ]; then \
	    $(call FLOW,$$unit,$(PNR_BUILD)) run RUN_SCRIPT=$(ROOT)/syn/route_timing.tcl \
	      RUN_LOG_NAME_STEM=6_route_timing; \
	  fi; \
	done
	@if [ "$(PNR_STAGE)" = finish ]; then python3 $(ROOT)/syn/pnr_report.py $(OUT) $(PNR_UNITS); fi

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

# SYNTHESIS AND TIMING
# gatesyn builds at the slow corner, then OpenSTA times setup (slow) and hold
# (fast) on the netlist. Results go to $(OUT)/synth/TOP or TOP-small.

SYNTH_BUILD ?= large
SYNTH_VT ?= RVT LVT
SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT ?= 2
# Register arrays above the house limit of 4,096 bits are listed in the
# summary; this bound only stops a run that would build a runaway array.
SYNTH_MEM_MAX_BITS ?= 16384
SYNTH_SDC := syn/wh_ifu.sdc
SYNTH_STA := syn/wh_sta.tcl
SYNTH_UNITS := wh_recovery wh_uop_queue wh_itlb wh_decoder wh_aligner wh_ftq wh_bpu wh_icache
SYNTH_SUFFIX = $(if $(filter small,$(SYNTH_BUILD)),-small,)

# $(call SYNTH_RUN,top,file list,folder)
define SYNTH_RUN
rm -rf $(3) && mkdir -p $(3) && \
gatesyn tools/synth.tcl top=$(1) files=$(2) out=$(3) sdc=$(SYNTH_SDC) \
  vt="$(SYNTH_VT)" threads=$(SYNTH_THREADS) effort=$(SYNTH_EFFORT) \
  mem_max=$(SYNTH_MEM_MAX_BITS) > $(3)/synth.log 2>&1 && \
STA_TOP=$(1) STA_NETLIST=$(3)/$(1).v STA_SDC=$(SYNTH_SDC) STA_OUT=$(3) \
  STA_VT="$(SYNTH_VT)" sta -no_init -exit $(SYNTH_STA) > $(3)/sta.log 2>&1 && \
tools/synth_summary.sh $(1) $(3) || { tail -20 $(3)/synth.log; exit 1; }
endef

# LAYOUT
# The stock flow on laypnr, from the netlist of SYNTH_RUN and syn/config.mk.
# $(call PNR_RUN,top,work folder)
define PNR_RUN
$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(1) WH_BUILD=$(SYNTH_BUILD) \
  WORK_HOME=$(CURDIR)/$(2) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(SYNTH_THREADS)
endef

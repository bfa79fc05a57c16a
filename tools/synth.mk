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
SYNTH_UNITS := wh_recovery wh_uop_queue wh_itlb wh_decoder wh_aligner wh_ftq wh_bpu wh_icache wh_cgp
SYNTH_SUFFIX = $(if $(filter small,$(SYNTH_BUILD)),-small,)
# Every unit's configuration parameter defaults to the large build.
SYNTH_PARAMS = $(if $(filter small,$(SYNTH_BUILD)),CFG=wh_pkg::WH_CFG_BUILD,)
# Inner stages of the build, kept beside the netlist for the equivalence check.
SYNTH_STAGES ?= yes

# $(call SYNTH_RUN,top,file list,folder)
define SYNTH_RUN
rm -rf $(3) && mkdir -p $(3) && \
gatesyn tools/synth.tcl top=$(1) files=$(2) out=$(3) sdc=$(SYNTH_SDC) \
  vt="$(SYNTH_VT)" threads=$(SYNTH_THREADS) effort=$(SYNTH_EFFORT) \
  mem_max=$(SYNTH_MEM_MAX_BITS) $(if $(filter yes,$(SYNTH_STAGES)),stages=$(3)/stages) \
  $(if $(SYNTH_PARAMS),params="$(SYNTH_PARAMS)") \
  > $(3)/synth.log 2>&1 && \
STA_TOP=$(1) STA_NETLIST=$(3)/$(1).v STA_SDC=$(SYNTH_SDC) STA_OUT=$(3) \
  STA_VT="$(SYNTH_VT)" sta -no_init -exit $(SYNTH_STA) > $(3)/sta.log 2>&1 && \
tools/synth_summary.sh $(1) $(3) || { tail -20 $(3)/synth.log; exit 1; }
endef

# LAYOUT
# The stock flow on laypnr, from the netlist of SYNTH_RUN under $(OUT)/synth
# and syn/config.mk, then tools/pnr_report.tcl on the routed unit. A rerun
# starts from a clean unit folder.
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(1) WH_BUILD=$(SYNTH_BUILD) \
  WH_SYNTH_DIR=$(abspath $(OUT))/synth \
  WORK_HOME=$(abspath $(2)) OPENROAD_EXE=$(LAYOUT_EXE) NUM_CORES=$(SYNTH_THREADS) \
  $(if $(filter $(1)$(SYNTH_SUFFIX),$(PNR_ROUTED_REPAIR)),POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/pnr_routed_repair.tcl \
    WH_ROUTED_HOLD_MARGIN=$(PNR_ROUTED_HOLD_MARGIN)) \
  $(if $(filter $(1)$(SYNTH_SUFFIX),$(PNR_TREE_SKEW)),CTS_ARGS="-sink_clustering_enable -repair_clock_nets \
    -max_skew $(PNR_TREE_MAX_SKEW)")

# Layouts (unit and build) whose timing is repaired once more after the
# detailed route, by tools/pnr_routed_repair.tcl: those that missed setup or
# hold on the extracted wires of the final route.
PNR_ROUTED_REPAIR ?= wh_bpu wh_bpu-small wh_icache wh_uop_cache wh_uop_cache-small
# Hold margin of that repair, in ps, the largest HOLD_SLACK_MARGIN of these
# layouts.
PNR_ROUTED_HOLD_MARGIN ?= 25

# Layouts whose clock tree is built with laypnr's bound on skew, in ps. Left
# free, the large I-cache's tree spent 258 ps of skew on its own paths and
# launched a register-to-port path 357 ps after the port clock. The flow's
# other tree options stay as they are.
PNR_TREE_SKEW ?= wh_icache
PNR_TREE_MAX_SKEW ?= 100

# $(call PNR_RUN,top,work folder)
define PNR_RUN
rm -rf $(foreach kind,logs objects reports results,$(2)/$(kind)/asap7/$(1)$(SYNTH_SUFFIX)) && \
$(PNR_FLOW) && \
$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/tools/pnr_report.tcl RUN_LOG_NAME_STEM=wh_signoff \
  > /dev/null 2>&1 && \
cat $(2)/reports/asap7/$(1)$(SYNTH_SUFFIX)/base/wh_signoff.txt
endef

# RELEASE LAYOUT CHECK
# Every net routed, no router violation, setup met at the slow corner and hold
# at the fast one, and the routed netlist proved equal to the RTL.
# $(call PNR_CHECK,top[,build]), the build SYNTH_BUILD's when not given
PNR_CHECK = tools/pnr_check.sh $(1) $(OUT) $(or $(2),$(SYNTH_BUILD))

# Units of the release layout check, in the order they are run. The whole
# design is far past the size that the flow takes in one piece.
PNR_UNITS := wh_recovery wh_itlb wh_decoder wh_aligner wh_ftq wh_bpu wh_ras wh_cgp wh_uop_queue wh_uop_cache wh_regs wh_icache

# GATE-LEVEL RESET
# A routed unit netlist from unknown register values.
# $(call PNR_GATE_SIM,top,testbench,testbench top)
PNR_GATE_SIM = tools/pnr_gate_sim.sh $(1) $(2) $(3) $(OUT) $(SYNTH_BUILD)

# WHOLE-DESIGN GATE LEVEL
# One front-end test on the netlist of the whole design from synthesis.
# $(call GATE_TOP_SIM,test)
GATE_TOP_SIM = tools/gate_top_sim.sh $(OUT) $(1) $(SYNTH_BUILD)

# Runs every proof and reachability check under formal/ and writes one result
# line per run. Each .sby names its sources relative to its own folder, so the
# prover runs there. Called from the top-level Makefile as
#   $(MAKE) -C formal RESULTS=$(abspath build/results)
# and usable alone from this folder.

SHELL := /bin/bash
ROOT := $(abspath ..)
OUT ?= $(ROOT)/build/formal
RESULTS ?= $(ROOT)/build/results
TIME_LIMIT ?= 600

# NAME:SBY:TASK
RUNS := \
  ftq:ftq/ftq.sby:prove \
  ftq-cover:ftq/ftq.sby:cover \
  uopq:uopq/uopq.sby:prove \
  uopq-cover:uopq/uopq.sby:cover \
  icache-mshr:icache/mshr.sby:prove \
  icache-mshr-cover:icache/mshr.sby:cover \
  recovery:recovery/recovery.sby:prove \
  recovery-cover:recovery/recovery.sby:cover \
  itlb:itlb/itlb.sby:prove \
  itlb-cover:itlb/itlb.sby:cover \
  ras:ras/ras.sby:bmc \
  ras-cover:ras/ras.sby:cover \
  uopc:uopc/uopc.sby:prove

NAMES := $(foreach r,$(RUNS),$(word 1,$(subst :, ,$(r))))

.PHONY: all clean sources $(addprefix run-,$(NAMES))

all: $(addprefix run-,$(NAMES))

sources:
	@mkdir -p $(RESULTS)
	@rm -f $(RESULTS)/formal.txt

# A run passes only when the tool reports PASS; an error, an undecided
# induction, a failed check or a time-out is a fail.
define RUN_RULE
run-$(1): sources
	@mkdir -p $(OUT)
	@if (cd $(dir $(2)) && timeout $(TIME_LIMIT) sby -f --prefix $(OUT)/$(1) $(notdir $(2)) $(3)) \
	      > $(OUT)/$(1).log 2>&1 \
	      && grep -q "DONE (PASS" $(OUT)/$(1).log; then \
	  echo "pass formal-$(1)" | tee -a $(RESULTS)/formal.txt; \
	else \
	  grep -E "summary|Assert failed|ERROR" $(OUT)/$(1).log | tail -8; \
	  echo "fail formal-$(1)" | tee -a $(RESULTS)/formal.txt; \
	fi
endef

$(foreach r,$(RUNS),$(eval $(call RUN_RULE,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))),$(word 3,$(subst :, ,$(r))))))

clean:
	rm -rf $(OUT)

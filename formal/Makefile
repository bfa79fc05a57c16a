# Runs every proof and reachability check under formal/ and writes one result
# line per run. Each .sby names its sources relative to its own folder, so the
# prover runs there. Called from the top-level Makefile as
#   $(MAKE) -C formal RESULTS=$(abspath build/results)
# and usable alone from this folder.

SHELL := /bin/bash
ROOT := $(abspath ..)
OUT ?= $(ROOT)/build/formal
RESULTS ?= $(ROOT)/build/results
# Each prover process may use TIME_LIMIT seconds of processor time, so a
# loaded machine does not fail a proof that would finish. WALL_LIMIT only
# stops a run that hangs.
TIME_LIMIT ?= 600
WALL_LIMIT ?= 1800

# NAME:SBY:TASK for every task of every .sby one folder down. The main task
# (prove or bmc) takes the folder's name, joined by the file's name when the
# two differ, and every other task adds its own name (ftq, ftq-cover,
# icache-mshr). A .sby without tasks runs once under the bare name.
SBY_FILES := $(sort $(wildcard */*.sby))
RUNS := $(shell for f in $(SBY_FILES); do \
  folder=$${f%%/*}; base=$$(basename $$f .sby); \
  stem=$$folder; [ "$$base" = "$$folder" ] || stem=$$folder-$$base; \
  tasks=$$(awk '/^\[/ { inside = ($$1 == "[tasks]"); next } inside && NF { sub(/:$$/, "", $$1); print $$1 }' $$f); \
  [ -n "$$tasks" ] || echo "$$stem:$$f:"; \
  main=""; \
  for t in $$tasks; do \
    if [ -z "$$main" ] && { [ "$$t" = prove ] || [ "$$t" = bmc ]; }; then \
      main=$$t; echo "$$stem:$$f:$$t"; \
    else \
      echo "$$stem-$$t:$$f:$$t"; \
    fi; \
  done; \
done)

NAMES := $(foreach r,$(RUNS),$(word 1,$(subst :, ,$(r))))

.PHONY: all clean sources $(addprefix run-,$(NAMES))

all: $(addprefix run-,$(NAMES))

sources:
	@mkdir -p $(RESULTS)
	@rm -f $(RESULTS)/formal.txt
	@[ -n "$(RUNS)" ] || echo "fail formal: no .sby file found" | tee -a $(RESULTS)/formal.txt

# A run passes only when the tool reports PASS; an error, an undecided
# induction, a failed check or either time limit is a fail.
define RUN_RULE
run-$(1): sources
	@mkdir -p $(OUT)
	@if (cd $(dir $(2)) && $(ROOT)/dv/scripts/job_slot.sh prlimit --cpu=$(TIME_LIMIT) timeout $(WALL_LIMIT) sby -f --prefix $(OUT)/$(1) $(notdir $(2)) $(3)) \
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

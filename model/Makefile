# Checks both fill models with Rumur. A model passes only when the verifier
# exits 0 and reports no error.
SHELL := /bin/bash
OUT ?= ../build/model
MODELS := fill_protocol fetch_pipeline

.PHONY: all $(MODELS)

all: $(MODELS)

$(MODELS):
	@mkdir -p $(OUT)
	@rumur --output $(OUT)/$@.c $@.m
	@cc -O2 -mcx16 -o $(OUT)/$@ $(OUT)/$@.c -lpthread
	@if timeout 600 $(OUT)/$@ > $(OUT)/$@.log 2>&1 && grep -q "No error found" $(OUT)/$@.log; then \
	  echo "pass model-$@"; \
	else \
	  tail -20 $(OUT)/$@.log; echo "fail model-$@"; exit 1; \
	fi

# Murphi models of same-line memory order (rumur)
#
# `model` checks both models as written and fails on any error, on a run that
# does not finish in MODEL_TIMEOUT, or on a missing tool. `model-hazards` runs
# each rejected rule and passes only if its run finds the expected error.

SHELL := /bin/bash
BUILD ?= build
MODEL_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
MODEL_BUILD := $(BUILD)/murphi
MODEL_TIMEOUT ?= 300
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16
RUMUR ?= rumur

MODELS := vt_line_protocol vt_txq_pipeline

# variant name, model, constants to flip, expected error
HAZARDS := \
  line_early_release:vt_line_protocol:EARLY_RELEASE=true:column.command.out.of.admission.order \
  line_early_release_data:vt_line_protocol:EARLY_RELEASE=true,CHECK_ORDER=false:stale \
  txq_drain_chain:vt_txq_pipeline:DRAIN_FIX=false,AGING=false:queued.entries.make.no.progress \
  txq_drain_aged:vt_txq_pipeline:DRAIN_FIX=false:queued.entries.make.no.progress \
  txq_insert_blind:vt_txq_pipeline:INSERT_SEES_ISSUE=false:predecessor.names.a.live.entry \
  txq_hit_current:vt_txq_pipeline:HIT_FROM_NEXT=false:row-hit.bit.matches.the.bank

.PHONY: model model-hazards

model:
	@mkdir -p $(MODEL_BUILD)
	@set -e; for m in $(MODELS); do \
	  $(RUMUR) --output $(MODEL_BUILD)/$$m.c $(MODEL_DIR)$$m.m; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$$m $(MODEL_BUILD)/$$m.c -lpthread; \
	  status=0; start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$m > $(MODEL_BUILD)/$$m.log 2>&1 || status=$$?; \
	  echo "$$m: $$(grep 'rules fired in' $(MODEL_BUILD)/$$m.log | tail -1 | sed 's/^[[:space:]]*//'), $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -eq 124 ]; then echo "$$m: did not finish in $(MODEL_TIMEOUT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$$m.log; then \
	    grep -A2 "error trace for" $(MODEL_BUILD)/$$m.log || true; \
	    echo "$$m: FAILED, see $(MODEL_BUILD)/$$m.log"; exit 1; fi; \
	done

model-hazards:
	@mkdir -p $(MODEL_BUILD)
	@set -e; for h in $(HAZARDS); do \
	  name=$${h%%:*}; rest=$${h#*:}; model=$${rest%%:*}; rest=$${rest#*:}; \
	  flips=$${rest%%:*}; expect=$${rest#*:}; \
	  cp $(MODEL_DIR)$$model.m $(MODEL_BUILD)/$$name.m; \
	  for f in $${flips//,/ }; do \
	    key=$${f%%=*}; value=$${f#*=}; \
	    grep -q "^  $$key: " $(MODEL_BUILD)/$$name.m || { echo "$$name: no constant $$key"; exit 1; }; \
	    sed -i "s/^  $$key: [a-z]*;/  $$key: $$value;/" $(MODEL_BUILD)/$$name.m; \
	  done; \
	  $(RUMUR) --threads 1 --output $(MODEL_BUILD)/$$name.c $(MODEL_BUILD)/$$name.m; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread; \
	  status=0; timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1 || status=$$?; \
	  if [ $$status -eq 124 ]; then echo "$$name: did not finish"; exit 1; fi; \
	  if grep -q "$$expect" $(MODEL_BUILD)/$$name.log; then \
	    echo "$$name: found as expected ($$(grep -c '^Rule' $(MODEL_BUILD)/$$name.log) cycles or steps)"; \
	  else \
	    echo "$$name: expected error not found, see $(MODEL_BUILD)/$$name.log"; exit 1; fi; \
	done

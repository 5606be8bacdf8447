# Layout at ASAP7 with OpenROAD-flow-scripts, one unit at a time at reduced sizes
PNR_DIR = $(BUILD)/pnr
PNR_CORES ?= 3
OPENROAD ?= openroad

# Sizes are cut until a unit is about 30,000 cells or less. Queue depths stay
# at 16 or more where a RAM behind vt_ram_1r1w must stay over the macro limit.
PNR_UNITS = ecc qos txq rdret port actgov init refm pwr sched tcheck
pnr_params_port = NUM_SUBCH=2 NUM_RANKS=2 PORT_INDEX=0
pnr_params_qos = NUM_PORTS=4 NUM_SUBCH=2 RQ_DEPTH=32 WQ_DEPTH=16
pnr_params_txq = RQ_DEPTH=16 WQ_DEPTH=16 NUM_RANKS=1
pnr_params_sched = NUM_PORTS=2 NUM_RANKS=1 RQ_DEPTH=8 WQ_DEPTH=8 TCHECK_KEPT_BANKS=4
pnr_params_tcheck = NUM_RANKS=1 KEPT_BANKS=8
pnr_params_refm = NUM_RANKS=2
pnr_params_actgov = NUM_PORTS=2 NUM_SUBCH=1 NUM_RANKS=1
pnr_params_ecc = NUM_SUBCH=2 NUM_RANKS=2 SUBCH_INDEX=0 WQ_DEPTH=32
pnr_params_rdret = NUM_PORTS=2 NUM_SUBCH=1 ROB_DEPTH=32
pnr_params_pwr = NUM_RANKS=2
pnr_params_init = NUM_PORTS=2 NUM_SUBCH=1 NUM_RANKS=1 RQ_DEPTH=32 WQ_DEPTH=16 ROB_DEPTH=32

# Core utilization in percent. vt_qos and vt_sched are held low so their pins
# fit around the core, and units with RAM macros leave room for their halos.
pnr_util = $(if $(pnr_util_$(1)),$(pnr_util_$(1)),40)
pnr_util_qos = 20
pnr_util_txq = 35
pnr_util_rdret = 30
pnr_util_pwr = 30
pnr_util_sched = 25

# Other flow settings by unit. vt_txq's global route ended one track short on
# M4 with the platform's 25% layer adjustment, and at 30% utilization its
# detailed placement found no room beside the write data buffer's tiles, so
# it keeps 35% and routes with a 20% adjustment.
pnr_flow_args_txq = FASTROUTE_TCL=$(CURDIR)/syn/asap7/fastroute.tcl ROUTING_LAYER_ADJUSTMENT=0.20
# vt_rdret's RAM tiles sit in blocks wider than the legalizer's reach, so a
# buffer that repair puts over a block found no row, and at 25% utilization
# its global route overflowed. Wider halos leave rows between the tiles.
pnr_flow_args_rdret = MACRO_PLACE_HALO='5 5'

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS))
.PRECIOUS: $(PNR_DIR)/vt_%/elab.v $(PNR_DIR)/vt_%/layout.v

# Two layouts side by side at most (make -j2), and on a 24 GB machine only
# with nothing else running, because one unit's detailed routing takes up to
# 11 GB
pnr: $(addprefix pnr-,$(PNR_UNITS))
	@$(MAKE) --no-print-directory pnr-report

# vt_sched is 101,000 cells even with one rank and eight-entry queues, and
# 84,000 of them are the per-bank timing counters of vt_tcheck. The
# scheduler's layout keeps vt_tcheck inside, with counters for 4 of the 32
# banks, so the paths from the checker through the pick and back stay
# flop-to-flop in one layout. vt_tcheck alone has a target of its own with 8.
$(PNR_DIR)/vt_%/elab.v: $(wildcard rtl/*.sv rtl/*.f) | synth-tools
	@$(call synth_elab,vt_$*,rtl/vt_dmc_common.f,--allow-toplevel-iface-ports $(addprefix -G ,$(pnr_params_$*)),vt_$*)

# Port bits that connect to nothing are dropped, one pin per bit kept
$(PNR_DIR)/vt_%/layout.v: $(PNR_DIR)/vt_%/elab.v syn/pnr_ports.py
	@set -e; \
	$(YOSYS) -q -l $(@D)/ports.log -p "read_liberty -lib $(SYNTH_MACRO_LIB); read_verilog -sv $<; \
	  hierarchy -top vt_$*; proc; splitnets -ports; opt_clean -purge; write_json $(@D)/ports.json"; \
	python3 syn/pnr_ports.py $(@D)/ports.json $(@D)/layout.json vt_$* | tee $(@D)/ports.txt; \
	$(YOSYS) -q -p "read_json $(@D)/layout.json; hierarchy -top vt_$*; write_verilog -noattr $@"

# The flow's own Makefile runs serially, because its copy steps race when it
# shares the jobserver of a parallel make.
pnr_flow = TMPDIR=/tmp VT_LAYOUT_UNIT=vt_$(1) $(MAKE) -j1 --no-print-directory -C $(PNR_DIR)/vt_$(1) \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYNTH_CONFIG) DESIGN_NAME=vt_$(1) WORK_HOME=$(PNR_DIR)/vt_$(1)/flow \
  NUM_CORES=$(PNR_CORES) VERILOG_FILES=$(PNR_DIR)/vt_$(1)/layout.v CORE_UTILIZATION=$(call pnr_util,$(1)) $(pnr_flow_args_$(1))

# PNR_RESUME=1 goes on from the last step that a killed run finished, and
# the run time adds up every attempt.
PNR_RESUME ?=

$(addprefix pnr-,$(PNR_UNITS)): pnr-%: $(PNR_DIR)/vt_%/layout.v $(SYNTH_CONFIG) $(SYNTH_SDC)
	@echo "pnr vt_$*: OpenROAD flow to finish ($(pnr_params_$*)), log in $(PNR_DIR)/vt_$*/flow.log"
	@$(if $(PNR_RESUME),true,rm -rf $(PNR_DIR)/vt_$*/flow $(PNR_DIR)/vt_$*/flow_attempts $(PNR_DIR)/vt_$*/flow.log)
	@rm -f $(PNR_DIR)/vt_$*/flow_seconds
	@start=$$(date +%s); \
	$(call pnr_flow,$*) finish >> $(PNR_DIR)/vt_$*/flow.log 2>&1; \
	status=$$?; \
	echo $$(( $$(date +%s) - start )) >> $(PNR_DIR)/vt_$*/flow_attempts; \
	test $$status -eq 0 || { tail -20 $(PNR_DIR)/vt_$*/flow.log >&2; exit 1; }; \
	awk '{ total += $$1 } END { print total }' $(PNR_DIR)/vt_$*/flow_attempts > $(PNR_DIR)/vt_$*/flow_seconds
	@$(MAKE) --no-print-directory $(PNR_DIR)/vt_$*/sta/summary.txt

# Both corners on the routed netlist and its extracted parasitics
$(PNR_DIR)/vt_%/sta/summary.txt: $(PNR_DIR)/vt_%/flow_seconds syn/pnr_sta.tcl | synth-tools
	@set -euo pipefail; \
	mkdir -p $(@D); \
	wc_libs=$$($(call pnr_flow,$*) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	bc_libs=$$($(call pnr_flow,$*) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p'); \
	test -n "$$wc_libs" && test -n "$$bc_libs"; \
	VT_DESIGN=vt_$* VT_RESULTS=$(PNR_DIR)/vt_$*/flow/results/asap7/vt_$*/base VT_REPORTS=$(@D) \
	  VT_WC_LIBS="$$wc_libs" VT_BC_LIBS="$$bc_libs" \
	  $(OPENROAD) -no_init -no_splash -exit syn/pnr_sta.tcl > $(@D)/sta.log 2>&1 \
	  || { tail -20 $(@D)/sta.log >&2; exit 1; }

# Every unit's figures. A unit whose layout has not finished is reported as
# missing and fails the target.
pnr-report:
	@for unit in $(PNR_UNITS); do \
	  if [ -f $(PNR_DIR)/vt_$$unit/flow_seconds ]; then \
	    $(MAKE) --no-print-directory $(PNR_DIR)/vt_$$unit/sta/summary.txt || exit 1; \
	  fi; \
	done
	@python3 syn/pnr_report.py $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/vt_$(unit))

# Gate-level simulation of the small build's netlist, outside CI. Both cases
# run on Icarus and the ASAP7 cell models (the smoke case takes about 16
# minutes). GLS_SIM=verilator runs the smoke case on the netlist flattened
# onto the cells' Liberty functions instead. Internal net names are purged
# there, which keeps Verilator under 4 GB (it passed 6 GB with them).
GLS_SIM ?= icarus
GLS_NETLIST = $(SYNTH_DIR)/vt_dmc_small/netlist.v
GLS_MODEL = $(BUILD)/gls/vt_dmc_small_cells.v
GLS_CELL_LIBS = $(foreach group,AO INVBUF OA SIMPLE SEQ, \
  $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group)_RVT_TT_nldm_2*))

$(GLS_MODEL): $(GLS_NETLIST) | synth-tools
	@mkdir -p $(@D)
	@test $(words $(GLS_CELL_LIBS)) -eq 5 || { echo "ASAP7 RVT Liberty files missing" >&2; exit 1; }
	$(YOSYS) -q -l $(@D)/model.log -p " \
	  $(foreach lib,$(GLS_CELL_LIBS),read_liberty -ignore_miss_func $(lib);) \
	  read_liberty -lib $(SYNTH_MACRO_LIB); \
	  read_verilog $<; \
	  hierarchy -check -top vt_dmc_small; \
	  flatten; \
	  delete t:\$$scopeinfo; \
	  opt_clean -purge; \
	  write_verilog -noattr $@"

.PHONY: gls
gls: venv $(GLS_NETLIST) $(if $(filter verilator,$(GLS_SIM)),$(GLS_MODEL))
	VT_BUILD=$(BUILD)/sim VT_NETLIST=$(GLS_NETLIST) VT_GLS_MODEL=$(GLS_MODEL) VT_GLS_SIM=$(GLS_SIM) \
	  $(PYTHON) -m pytest -q -rfEX --durations=0 dv/gls

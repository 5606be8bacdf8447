# Synthesis at ASAP7 with OpenROAD-flow-scripts, then OpenSTA at both corners
SYNTH_CORES ?= 2
SYNTH_DIR = $(BUILD)/synth
SYNTH_CONFIG := $(CURDIR)/syn/asap7/config.mk
SYNTH_SDC := $(CURDIR)/syn/asap7/constraint.sdc
SYNTH_MACRO_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib
STA ?= sta

# The large build does not fit the machine in one run, so it is synthesized
# unit by unit at the large build's parameters. vt_init, vt_actgov and
# vt_ecc_log make up the top glue. A whole vt_subch ran abc out of memory
# (10 GB), so the subchannel goes as its units, and synth-large-subch is left
# for a machine with room.
SYNTH_LARGE_UNITS = sched txq refm ecc pwr qos rdret port init actgov ecc_log
synth_params_subch = NUM_PORTS=8 NUM_RANKS=2 RQ_DEPTH=64 WQ_DEPTH=32
synth_params_sched = NUM_PORTS=8 NUM_RANKS=2 RQ_DEPTH=64 WQ_DEPTH=32
synth_params_txq = RQ_DEPTH=64 WQ_DEPTH=32 NUM_RANKS=2
synth_params_refm = NUM_RANKS=2
synth_params_ecc = NUM_SUBCH=2 NUM_RANKS=2 WQ_DEPTH=32
synth_params_pwr = NUM_RANKS=2
synth_params_qos = NUM_PORTS=8 NUM_SUBCH=2
synth_params_rdret = NUM_PORTS=8 NUM_SUBCH=2 ROB_DEPTH=64
synth_params_port = NUM_SUBCH=2 NUM_RANKS=2 PORT_INDEX=0
synth_params_init = NUM_PORTS=8 NUM_SUBCH=2 NUM_RANKS=2 RQ_DEPTH=64 WQ_DEPTH=32 ROB_DEPTH=64
synth_params_actgov = NUM_PORTS=8 NUM_SUBCH=2 NUM_RANKS=2
synth_params_ecc_log = NUM_SUBCH=2

# What the flow reads. With flat we elaborate with read_slang first and hand
# the flow that netlist as its only source. With direct the flow reads the
# build's file list, and its own front end keeps the hierarchy until synthesis
# flattens it. A modport must then list as outputs only what its module
# drives, because the front end gives a listed output that the module leaves
# undriven an X driver, which opt_clean prefers to the real one.
SYNTH_SOURCES ?= flat

# A large-build unit's top module and its parameters as the flow takes them
synth_top = $(patsubst vt_large_%,vt_%,$(1))
synth_unit_params = $(if $(filter vt_large_%,$(1)),$(subst =, ,$(synth_params_$(patsubst vt_large_%,%,$(1)))))

synth_flow_common = $(MAKE) --no-print-directory -C $(SYNTH_DIR)/$(1) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYNTH_CONFIG) WORK_HOME=$(SYNTH_DIR)/$(1)/flow NUM_CORES=$(SYNTH_CORES)

ifeq ($(SYNTH_SOURCES),flat)
synth_flow = $(synth_flow_common) DESIGN_NAME=$(1) VERILOG_FILES=$(SYNTH_DIR)/$(1)/elab.v
synth_netlist_top = $(1)
else ifeq ($(SYNTH_SOURCES),direct)
synth_flow = $(synth_flow_common) DESIGN_NAME=$(call synth_top,$(1)) DESIGN_NICKNAME=$(1) \
  $(if $(filter vt_large_%,$(1)),VT_FILE_LIST=rtl/vt_dmc_common.f \
    SYNTH_SLANG_ARGS='--unroll-limit=65536 --allow-toplevel-iface-ports' \
    VERILOG_TOP_PARAMS='$(call synth_unit_params,$(1))')
synth_netlist_top = $(call synth_top,$(1))
else
$(error SYNTH_SOURCES must be flat or direct)
endif

.PHONY: synth synth-tools synth-small synth-large $(addprefix synth-large-,$(SYNTH_LARGE_UNITS) subch)
.PRECIOUS: $(SYNTH_DIR)/vt_large_%/elab.v $(SYNTH_DIR)/%/netlist.v

synth: synth-small synth-large

# One unit at a time, to stay within the memory a shared machine can spare
synth-large:
	@set -e; for unit in $(SYNTH_LARGE_UNITS); do $(MAKE) --no-print-directory synth-large-$$unit; done

synth-small: synth-sta-vt_dmc_small

# Cells by unit of the small build. The flow reads the file list and
# synthesizes hierarchically, so every module above the platform's minimum
# size is kept and its cells count towards the innermost unit instance that
# contains it. A unit's own module may be dissolved into its parent, and its
# logic then counts there. Nothing is optimized across a kept module's ports,
# so the total comes out above the flat build's count.
SYNTH_SMALL_UNITS = u_dmc.g_port[*].u_port u_dmc.u_qos u_dmc.g_subch[*].u_subch \
  $(addprefix u_dmc.g_subch[*].u_subch.,u_txq u_sched u_refm u_pwr u_ecc) \
  $(addprefix u_dmc.,u_safe_ctrl u_rdret u_ecc_log u_actgov u_init)

.PHONY: synth-small-units
synth-small-units: | synth-tools
	@set -e; \
	work=$(SYNTH_DIR)/vt_dmc_small_units; \
	rm -rf $$work/flow; \
	mkdir -p $$work; \
	echo "synth vt_dmc_small by unit: OpenROAD flow synth, log in $$work/flow.log"; \
	$(MAKE) --no-print-directory -C $$work -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYNTH_CONFIG) \
	  DESIGN_NAME=vt_dmc_small DESIGN_NICKNAME=vt_dmc_small_units WORK_HOME=$$work/flow \
	  NUM_CORES=$(SYNTH_CORES) SYNTH_HIERARCHICAL=1 synth \
	  > $$work/flow.log 2>&1 || { tail -20 $$work/flow.log >&2; exit 1; }; \
	if grep -q "Driver-driver conflict" $$work/flow.log; then \
	  echo "synth vt_dmc_small by unit: driver conflicts in $$work/flow.log" >&2; exit 1; \
	fi; \
	python3 syn/unit_cells.py $$work/flow/reports/asap7/vt_dmc_small_units/base/synth_stat.txt \
	  $(foreach unit,$(SYNTH_SMALL_UNITS),'$(unit)') | tee $$work/units.txt

$(addprefix synth-large-,$(SYNTH_LARGE_UNITS) subch): synth-large-%: synth-sta-vt_large_%

synth-tools:
	@for tool in $(YOSYS) $(STA); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME is not an OpenROAD-flow-scripts tree" >&2; exit 1; }

# Flat elaboration
synth_elab = \
	set -e; \
	mkdir -p $(@D); \
	echo "synth $(1): elaborate"; \
	start=$$(date +%s); \
	$(YOSYS) -q -l $(@D)/elab.log -p " \
	  read_liberty -lib $(SYNTH_MACRO_LIB); \
	  read_slang -D SYNTHESIS -D VT_ASAP7 --compat=vcs --ignore-assertions \
	    --unroll-limit=65536 $(3) -f $(2) --top $(4); \
	  hierarchy -check -top $(4); \
	  bwmuxmap; \
	  $(if $(filter-out $(1),$(4)),rename $(4) $(1);) \
	  write_verilog -noattr $@"; \
	echo $$(( $$(date +%s) - start )) > $(@D)/elab_seconds

$(SYNTH_DIR)/vt_dmc_small/elab.v: $(wildcard rtl/*.sv rtl/*.f) | synth-tools
	@$(call synth_elab,vt_dmc_small,rtl/vt_dmc_small.f,,vt_dmc_small)

# A unit's interface ports become plain ports of the unit's own top
$(SYNTH_DIR)/vt_large_%/elab.v: $(wildcard rtl/*.sv rtl/*.f) | synth-tools
	@$(call synth_elab,vt_large_$*,rtl/vt_dmc_common.f,--allow-toplevel-iface-ports $(addprefix -G ,$(synth_params_$*)),vt_$*)

ifeq ($(SYNTH_SOURCES),flat)
synth_netlist_inputs = $(SYNTH_DIR)/%/elab.v
else
synth_netlist_inputs = $(wildcard rtl/*.sv rtl/*.f)
endif

$(SYNTH_DIR)/%/netlist.v: $(synth_netlist_inputs) $(SYNTH_CONFIG) $(SYNTH_SDC) | synth-tools
	@echo "synth $*: OpenROAD flow synth from $(SYNTH_SOURCES) sources, log in $(@D)/flow.log"
	@mkdir -p $(@D)
	@rm -rf $(@D)/flow
	@start=$$(date +%s); \
	TMPDIR=/tmp $(call synth_flow,$*) synth > $(@D)/flow.log 2>&1 \
	  || { tail -20 $(@D)/flow.log >&2; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(@D)/flow_seconds
	@if grep -q "Driver-driver conflict" $(@D)/flow.log; then \
	  echo "synth $*: driver conflicts in $(@D)/flow.log" >&2; exit 1; \
	fi
	@cp $(SYNTH_DIR)/$*/flow/results/asap7/$*/base/1_2_yosys.v $@

# OpenSTA of a netlist at both corners: $(1) is the run's name, $(2) its top module
synth_sta = \
	set -euo pipefail; \
	work=$(SYNTH_DIR)/$(1); \
	mkdir -p $$work/sta; \
	wc_libs=$$($(call synth_flow,$(1)) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	bc_libs=$$($(call synth_flow,$(1)) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p'); \
	test -n "$$wc_libs" && test -n "$$bc_libs"; \
	echo "synth $(1): OpenSTA, reports in $$work/sta"; \
	VT_DESIGN=$(2) VT_NETLIST=$$work/netlist.v VT_SDC=$(SYNTH_SDC) \
	  VT_WC_LIBS="$$wc_libs" VT_BC_LIBS="$$bc_libs" VT_REPORTS=$$work/sta \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $$work/sta/sta.log 2>&1 \
	  || { tail -20 $$work/sta/sta.log >&2; exit 1; }; \
	summary=$$work/sta/summary.txt; \
	for field in cells area "RAM macros" "setup WNS" "setup TNS" "hold WNS"; do \
	  grep -q "^$$field " $$summary || { echo "no $$field in $$summary" >&2; exit 1; }; \
	done; \
	test $$(grep -cE '^ +[0-9]+ +-?[0-9.]+ ' $$summary) -eq 20 \
	  || { echo "fewer than 20 setup paths in $$summary" >&2; exit 1; }; \
	if [ -f $$work/elab_seconds ]; then \
	  printf '%-24s %d s\n' "elaboration time" $$(cat $$work/elab_seconds) >> $$summary; \
	fi; \
	printf '%-24s %d s\n' "flow synth time" $$(cat $$work/flow_seconds) >> $$summary; \
	cat $$summary

synth-sta-%: $(SYNTH_DIR)/%/netlist.v syn/sta.tcl | synth-tools
	@$(call synth_sta,$*,$(call synth_netlist_top,$*))

# One subchannel at the large build's parameters, synthesized hierarchically
# so that abc maps one unit at a time and stays within the machine's memory.
# Paths between the subchannel's units are then timed whole, and only the
# subchannel's own ports get the SDC's budgets.
SUBCH_UNITS = u_txq u_sched u_refm u_pwr u_ecc

.PHONY: synth-large-subch-units
synth-large-subch-units: syn/sta.tcl | synth-tools
	@set -e; \
	work=$(SYNTH_DIR)/vt_large_subch_units; \
	rm -rf $$work; \
	mkdir -p $$work; \
	echo "synth vt_large_subch_units: OpenROAD flow synth, log in $$work/flow.log"; \
	start=$$(date +%s); \
	TMPDIR=/tmp $(MAKE) --no-print-directory -C $$work -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYNTH_CONFIG) \
	  DESIGN_NAME=vt_subch DESIGN_NICKNAME=vt_large_subch_units WORK_HOME=$$work/flow \
	  NUM_CORES=$(SYNTH_CORES) SYNTH_HIERARCHICAL=1 VT_FILE_LIST=rtl/vt_dmc_common.f \
	  SYNTH_SLANG_ARGS='--unroll-limit=65536 --allow-toplevel-iface-ports' \
	  VERILOG_TOP_PARAMS='$(subst =, ,$(synth_params_subch))' synth \
	  > $$work/flow.log 2>&1 || { tail -20 $$work/flow.log >&2; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $$work/flow_seconds; \
	if grep -q "Driver-driver conflict" $$work/flow.log; then \
	  echo "synth vt_large_subch_units: driver conflicts in $$work/flow.log" >&2; exit 1; \
	fi; \
	cp $$work/flow/results/asap7/vt_large_subch_units/base/1_2_yosys.v $$work/netlist.v; \
	python3 syn/unit_cells.py $$work/flow/reports/asap7/vt_large_subch_units/base/synth_stat.txt \
	  $(foreach unit,$(SUBCH_UNITS),'$(unit)') | tee $$work/units.txt
	@$(call synth_sta,vt_large_subch_units,vt_subch)

# Whole large build from its unit netlists
include syn/top.mk

# Synthesis at ASAP7 with OpenROAD-flow-scripts, then OpenSTA at both corners
SYNTH_BUILDS ?= small
SYNTH_CORES ?= 2
SYNTH_DIR = $(BUILD)/synth
SYNTH_CONFIG := $(CURDIR)/syn/asap7/config.mk
SYNTH_SDC := $(CURDIR)/syn/asap7/constraint.sdc
SYNTH_MACRO_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib
STA ?= sta

synth_flow = $(MAKE) --no-print-directory -C $(SYNTH_DIR)/vt_dmc_$* -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYNTH_CONFIG) DESIGN_NAME=vt_dmc_$* WORK_HOME=$(SYNTH_DIR)/vt_dmc_$*/flow \
  VERILOG_FILES=$(SYNTH_DIR)/vt_dmc_$*/elab.v NUM_CORES=$(SYNTH_CORES)

.PHONY: synth-tools $(addprefix synth-,$(SYNTH_BUILDS))
.PRECIOUS: $(SYNTH_DIR)/vt_dmc_%/elab.v $(SYNTH_DIR)/vt_dmc_%/netlist.v

synth: $(addprefix synth-,$(SYNTH_BUILDS))

synth-tools:
	@for tool in $(YOSYS) $(STA); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME is not an OpenROAD-flow-scripts tree" >&2; exit 1; }

# The flow reads the sources with slang --keep-hierarchy, which refuses
# vt_subch because its maint port is an interface port without a modport.
# We elaborate the build flat with read_slang first and hand that netlist to
# the flow as its only source.
$(SYNTH_DIR)/vt_dmc_%/elab.v: $(wildcard rtl/*.sv rtl/*.f) | synth-tools
	@mkdir -p $(@D)
	@echo "synth vt_dmc_$*: elaborate"
	@set -e; \
	start=$$(date +%s); \
	$(YOSYS) -q -l $(@D)/elab.log -p " \
	  read_liberty -lib $(SYNTH_MACRO_LIB); \
	  read_slang -D SYNTHESIS -D VT_ASAP7 --compat=vcs --ignore-assertions \
	    --unroll-limit=65536 -f rtl/vt_dmc_$*.f --top vt_dmc_$*; \
	  hierarchy -check -top vt_dmc_$*; \
	  bwmuxmap; \
	  write_verilog -noattr $@"; \
	echo $$(( $$(date +%s) - start )) > $(@D)/elab_seconds

$(SYNTH_DIR)/vt_dmc_%/netlist.v: $(SYNTH_DIR)/vt_dmc_%/elab.v $(SYNTH_CONFIG) $(SYNTH_SDC)
	@echo "synth vt_dmc_$*: OpenROAD flow synth, log in $(@D)/flow.log"
	@rm -rf $(@D)/flow
	@start=$$(date +%s); \
	TMPDIR=/tmp $(synth_flow) synth > $(@D)/flow.log 2>&1 \
	  || { tail -20 $(@D)/flow.log >&2; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(@D)/flow_seconds
	@cp $(@D)/flow/results/asap7/vt_dmc_$*/base/1_2_yosys.v $@

$(addprefix synth-,$(SYNTH_BUILDS)): synth-%: $(SYNTH_DIR)/vt_dmc_%/netlist.v syn/sta.tcl | synth-tools
	@set -euo pipefail; \
	work=$(SYNTH_DIR)/vt_dmc_$*; \
	mkdir -p $$work/sta; \
	wc_libs=$$($(synth_flow) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	bc_libs=$$($(synth_flow) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p'); \
	test -n "$$wc_libs" && test -n "$$bc_libs"; \
	echo "synth vt_dmc_$*: OpenSTA, reports in $$work/sta"; \
	VT_DESIGN=vt_dmc_$* VT_NETLIST=$$work/netlist.v VT_SDC=$(SYNTH_SDC) \
	  VT_WC_LIBS="$$wc_libs" VT_BC_LIBS="$$bc_libs" VT_REPORTS=$$work/sta \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $$work/sta/sta.log 2>&1 \
	  || { tail -20 $$work/sta/sta.log >&2; exit 1; }; \
	summary=$$work/sta/summary.txt; \
	for field in cells area "setup WNS" "setup TNS" "hold WNS"; do \
	  grep -q "^$$field " $$summary || { echo "no $$field in $$summary" >&2; exit 1; }; \
	done; \
	test $$(grep -cE '^ +[0-9]+ +-?[0-9.]+ ' $$summary) -eq 20 \
	  || { echo "fewer than 20 setup paths in $$summary" >&2; exit 1; }; \
	printf '%-24s %d s\n' "elaboration time" $$(cat $$work/elab_seconds) >> $$summary; \
	printf '%-24s %d s\n' "flow synth time" $$(cat $$work/flow_seconds) >> $$summary; \
	cat $$summary

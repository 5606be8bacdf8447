# Synthesis at ASAP7 with OpenROAD-flow-scripts, then OpenSTA at both corners
SYNTH_BUILDS ?= small
SYNTH_CORES ?= 2
SYNTH_DIR = $(BUILD)/synth
SYNTH_CONFIG := $(CURDIR)/syn/asap7/config.mk
SYNTH_SDC := $(CURDIR)/syn/asap7/constraint.sdc
STA ?= sta

.PHONY: $(addprefix synth-,$(SYNTH_BUILDS))

synth: $(addprefix synth-,$(SYNTH_BUILDS))

# The flow reads the sources with slang --keep-hierarchy, which refuses
# vt_subch because its maint port is an interface port without a modport.
# We elaborate the build flat with read_slang first and hand that netlist to
# the flow as its only source.
$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	@set -euo pipefail; \
	for tool in $(YOSYS) $(STA); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done; \
	test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point at OpenROAD-flow-scripts" >&2; exit 1; }; \
	design=vt_dmc_$*; \
	work=$(SYNTH_DIR)/$$design; \
	rm -rf $$work; \
	mkdir -p $$work/sta; \
	flow="$(MAKE) --no-print-directory -C $$work -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(SYNTH_CONFIG) DESIGN_NAME=$$design WORK_HOME=$$work/flow \
	  VERILOG_FILES=$$work/$$design.v NUM_CORES=$(SYNTH_CORES)"; \
	start=$$(date +%s); \
	echo "synth $$design: elaborate"; \
	$(YOSYS) -q -l $$work/elab.log -p " \
	  read_liberty -lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib; \
	  read_slang -D SYNTHESIS -D VT_ASAP7 --compat=vcs --ignore-assertions \
	    --unroll-limit=65536 -f rtl/$$design.f --top $$design; \
	  hierarchy -check -top $$design; \
	  bwmuxmap; \
	  write_verilog -noattr $$work/$$design.v"; \
	echo "synth $$design: OpenROAD flow synth"; \
	TMPDIR=/tmp $$flow synth > $$work/flow.log 2>&1 || { tail -20 $$work/flow.log >&2; exit 1; }; \
	seconds=$$(( $$(date +%s) - start )); \
	netlist=$$work/flow/results/asap7/$$design/base/1_2_yosys.v; \
	test -s $$netlist; \
	wc_libs=$$($$flow print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	bc_libs=$$($$flow print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p'); \
	test -n "$$wc_libs" && test -n "$$bc_libs"; \
	echo "synth $$design: OpenSTA"; \
	VT_DESIGN=$$design VT_NETLIST=$$netlist VT_SDC=$(SYNTH_SDC) \
	  VT_WC_LIBS="$$wc_libs" VT_BC_LIBS="$$bc_libs" VT_REPORTS=$$work/sta \
	  $(STA) -no_init -no_splash -exit syn/sta.tcl > $$work/sta/sta.log 2>&1 \
	  || { tail -20 $$work/sta/sta.log >&2; exit 1; }; \
	summary=$$work/sta/summary.txt; \
	for field in cells area "setup WNS" "setup TNS" "hold WNS"; do \
	  grep -q "^$$field " $$summary || { echo "no $$field in $$summary" >&2; exit 1; }; \
	done; \
	test $$(grep -cE '^ +[0-9]+ +-?[0-9.]+ ' $$summary) -eq 20 \
	  || { echo "fewer than 20 setup paths in $$summary" >&2; exit 1; }; \
	printf '%-24s %d s\n' "synthesis time" $$seconds >> $$summary; \
	cat $$summary; \
	echo "reports in $$work/sta"

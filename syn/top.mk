# Whole large build timed from the unit netlists and a netlist of the glue
SYNTH_TOP = vt_large_top
SYNTH_TOP_WORK = $(SYNTH_DIR)/$(SYNTH_TOP)
SYNTH_TOP_NETLISTS = $(foreach unit,$(SYNTH_LARGE_UNITS),$(SYNTH_DIR)/vt_large_$(unit)/netlist.v)

.PHONY: synth-large-top
.PRECIOUS: $(SYNTH_TOP_WORK)/elab.v $(SYNTH_TOP_WORK)/glue.v

$(SYNTH_TOP_WORK)/elab.v: $(wildcard rtl/*.sv rtl/*.f) syn/top_glue.tcl | synth-tools
	@set -e; \
	mkdir -p $(@D); \
	echo "synth $(SYNTH_TOP): elaborate the glue"; \
	start=$$(date +%s); \
	VT_WORK=$(@D) VT_MACRO_LIB=$(SYNTH_MACRO_LIB) VT_UNITS='$(SYNTH_LARGE_UNITS)' \
	  $(YOSYS) -q -l $(@D)/elab.log -c syn/top_glue.tcl; \
	echo $$(( $$(date +%s) - start )) > $(@D)/elab_seconds

# The flow stops at the Yosys netlist, because its database step wants a
# LEF view of every instance and the units have none.
$(SYNTH_TOP_WORK)/glue.v: $(SYNTH_TOP_WORK)/elab.v $(SYNTH_CONFIG) $(SYNTH_SDC) | synth-tools
	@echo "synth $(SYNTH_TOP): OpenROAD flow synth of the glue, log in $(@D)/flow.log"
	@rm -rf $(@D)/flow
	@start=$$(date +%s); \
	TMPDIR=/tmp $(call synth_flow_common,$(SYNTH_TOP)) DESIGN_NAME=vt_dmc_large DESIGN_NICKNAME=$(SYNTH_TOP) \
	  VERILOG_FILES='$(@D)/elab.v $(@D)/units.v' \
	  SYNTH_BLACKBOXES='$(addprefix vt_large_,$(SYNTH_LARGE_UNITS))' \
	  $(@D)/flow/results/asap7/$(SYNTH_TOP)/base/1_2_yosys.v > $(@D)/flow.log 2>&1 \
	  || { tail -20 $(@D)/flow.log >&2; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(@D)/flow_seconds
	@if grep -q "Driver-driver conflict" $(@D)/flow.log; then \
	  echo "synth $(SYNTH_TOP): driver conflicts in $(@D)/flow.log" >&2; exit 1; \
	fi
	@cp $(@D)/flow/results/asap7/$(SYNTH_TOP)/base/1_2_yosys.v $@

# The unit netlists are not rebuilt here, because vt_sched alone takes over an
# hour. A missing one fails, and so does one whose ports differ from the RTL.
synth-large-top: $(SYNTH_TOP_WORK)/glue.v syn/top_ports.py syn/sta_top.tcl | synth-tools
	@set -euo pipefail; \
	work=$(SYNTH_TOP_WORK); \
	for netlist in $(SYNTH_TOP_NETLISTS); do \
	  test -f $$netlist || { echo "synth $(SYNTH_TOP): no unit netlist $$netlist" >&2; exit 1; }; \
	done; \
	echo "synth $(SYNTH_TOP): check the ports of every unit instance"; \
	python3 syn/top_ports.py --top vt_dmc_large --rtl $$work/units.v --elab $$work/elab.v --glue $$work/glue.v \
	  $(foreach unit,$(SYNTH_LARGE_UNITS),vt_large_$(unit)=$(SYNTH_DIR)/vt_large_$(unit)/netlist.v) \
	  > $$work/ports.txt || { cat $$work/ports.txt; exit 1; }; \
	mkdir -p $$work/sta; \
	wc_libs=$$($(call synth_flow,$(SYNTH_TOP)) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	bc_libs=$$($(call synth_flow,$(SYNTH_TOP)) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p'); \
	test -n "$$wc_libs" && test -n "$$bc_libs"; \
	echo "synth $(SYNTH_TOP): OpenSTA, reports in $$work/sta"; \
	start=$$(date +%s); \
	VT_DESIGN=vt_dmc_large VT_NETLISTS="$$work/glue.v $(SYNTH_TOP_NETLISTS)" VT_SDC=$(SYNTH_SDC) \
	  VT_WC_LIBS="$$wc_libs" VT_BC_LIBS="$$bc_libs" VT_REPORTS=$$work/sta \
	  /usr/bin/time -v -o $$work/sta/time.txt \
	  $(STA) -no_init -no_splash -exit syn/sta_top.tcl > $$work/sta/sta.log 2>&1 \
	  || { tail -20 $$work/sta/sta.log >&2; exit 1; }; \
	seconds=$$(( $$(date +%s) - start )); \
	grep -qx "link: end" $$work/sta/sta.log || { echo "synth $(SYNTH_TOP): the design did not link" >&2; exit 1; }; \
	if sed -n '/^link: begin$$/,/^link: end$$/p' $$work/sta/sta.log | grep -i warning >&2; then \
	  echo "synth $(SYNTH_TOP): warnings while linking, see $$work/sta/sta.log" >&2; exit 1; \
	fi; \
	summary=$$work/sta/summary.txt; \
	for field in cells area "RAM macros" "setup WNS" "setup TNS" "hold WNS"; do \
	  grep -q "^$$field " $$summary || { echo "no $$field in $$summary" >&2; exit 1; }; \
	done; \
	test $$(grep -cE '^ +[0-9]+ +-?[0-9.]+ ' $$summary) -eq 20 \
	  || { echo "fewer than 20 setup paths in $$summary" >&2; exit 1; }; \
	peak=$$(sed -n 's/^\s*Maximum resident set size (kbytes): //p' $$work/sta/time.txt); \
	printf '%-24s %d s\n' "glue elaboration time" $$(cat $$work/elab_seconds) >> $$summary; \
	printf '%-24s %d s\n' "glue flow synth time" $$(cat $$work/flow_seconds) >> $$summary; \
	printf '%-24s %d s\n' "OpenSTA time" $$seconds >> $$summary; \
	awk -v kb=$$peak 'BEGIN { printf "%-24s %.1f GB\n", "OpenSTA peak memory", kb / 1048576 }' >> $$summary; \
	cat $$work/ports.txt; \
	echo; \
	cat $$work/sta/units.txt; \
	echo; \
	cat $$summary; \
	echo; \
	cat $$work/sta/across.txt

# SymbiYosys proofs of the one-expression checker properties, one folder per unit and task
SBY ?= sby
FORMAL_DIR = $(BUILD)/formal
FORMAL_JOBS ?= 2
FORMAL_TASKS = vt_refm.gates vt_refm.debt_short vt_qos.starvation vt_qos.starvation_lat vt_refm.gates_bmc \
  vt_qos.starvation_bmc vt_qos.starvation_lat_bmc vt_qos.wait_bmc vt_qos.admission

.PHONY: formal $(addprefix formal-,$(FORMAL_TASKS))

# Every task runs even after a failure, then the report fails the target
# unless every property passed.
formal:
	@mkdir -p $(FORMAL_DIR)
	@-$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_TASKS))
	@python3 dv/formal/report.py $(addprefix $(FORMAL_DIR)/,$(FORMAL_TASKS))

$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@echo "sby $*"
	@$(SBY) -f -d $(FORMAL_DIR)/$* dv/formal/$(basename $*).sby $(subst .,,$(suffix $*)) \
	  > $(FORMAL_DIR)/$*.log 2>&1 || { tail -n 5 $(FORMAL_DIR)/$*.log; exit 1; }

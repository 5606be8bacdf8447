# SymbiYosys proofs: every task of every dv/formal/*.sby, one folder per task
SBY ?= sby
FORMAL_DIR = $(BUILD)/formal
FORMAL_JOBS ?= $(shell nproc)
FORMAL_CPU ?= 600
FORMAL_TIMEOUT ?= 3600

.PHONY: formal

# Tasks are read from the [tasks] sections at run time, so a new task needs no
# edit here. A file without tasks runs as one task under its own name. Every
# task runs even after a failure, then the report fails the target unless
# every property passed.
formal:
	@mkdir -p $(FORMAL_DIR)
	@for f in dv/formal/*.sby; do \
	  name=$$(basename $$f .sby); \
	  tasks=$$($(SBY) --dumptasks $$f) || exit 1; \
	  if [ -z "$$tasks" ]; then echo $$name; else printf "$$name.%s\n" $$tasks; fi; \
	done > $(FORMAL_DIR)/tasks
	@-$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $$(sed 's/^/formal-/' $(FORMAL_DIR)/tasks)
	@python3 dv/formal/report.py $$(sed 's|^|$(FORMAL_DIR)/|' $(FORMAL_DIR)/tasks)

# Each process of a task may take FORMAL_CPU seconds of CPU, so a task gets
# ten minutes of one core however loaded the machine is; the engine is then
# killed and the report says KILLED. The wall-clock limit FORMAL_TIMEOUT is
# only a backstop, set for a 2-core machine that also runs the tests; a task
# still running then is stopped and reported as TIMEOUT.
formal-%:
	@echo "sby $*"
	@rm -rf $(FORMAL_DIR)/$*
	@status=0; ulimit -t $(FORMAL_CPU); timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$* dv/formal/$(basename $*).sby \
	  $(subst .,,$(suffix $*)) > $(FORMAL_DIR)/$*.log 2>&1 || status=$$?; \
	if [ $$status = 124 ]; then echo TIMEOUT > $(FORMAL_DIR)/$*/status; fi; \
	if [ $$status != 0 ]; then tail -n 5 $(FORMAL_DIR)/$*.log; exit 1; fi

# Mutation runs for the units listed in dv/mutants/ci_units.txt
.PHONY: mutants

# The mutant builds link the Verilator runtime that make test compiles.
# MUTANT_JOBS rows run at once, half the cores when it is not set.
mutants: venv
	VT_RUNTIME_CACHE=$(BUILD)/sim/runtime $(PYTHON) dv/mutants/run.py --units-file dv/mutants/ci_units.txt \
	  --build $(BUILD)/mutants $(if $(MUTANT_JOBS),-j $(MUTANT_JOBS))

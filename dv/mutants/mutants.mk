# Mutation runs for the units listed in dv/mutants/ci_units.txt
.PHONY: mutants

mutants: venv
	$(PYTHON) dv/mutants/run.py --units-file dv/mutants/ci_units.txt --build $(BUILD)/mutants

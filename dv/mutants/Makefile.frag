# Mutants: every row of dv/mutants/mutants.md, or the rows of the units named in MUTANT_UNITS
# (for example make mutants MUTANT_UNITS="fe ret fault regs")
MUTANT_UNITS ?=
MUTANT_JOBS ?= 4
MUTANT_ARGS ?=

.PHONY: mutants

mutants: $(VENV)
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) $(MUTANT_ARGS) $(MUTANT_UNITS)

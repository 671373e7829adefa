# Jaworzno-RXDSP build targets

PYTHON ?= python3
MUTANT_JOBS ?= 4
TEST_JOBS ?= auto
export TMPDIR ?= /tmp

.PHONY: all lint elab formal test synth mutants mutant-proofs clean

all: lint elab test

lint:
	scripts/lint.sh

elab:
	scripts/elab.sh

# Prove the properties of dv/formal with SymbiYosys, two tasks at a time
formal:
	$(PYTHON) dv/formal/run.py

# Build every simulated configuration first, then hand out the tests longest first, one at a time
test:
	$(PYTHON) dv/tests/simrun.py
	$(PYTHON) -m pytest -v -n $(TEST_JOBS) --maxschedchunk 1 --durations 30 dv/tests

synth:
	syn/synth_all.sh

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --known dv/mutants_known.tsv

# Prove the equivalent mutants with eqy (not run in CI)
mutant-proofs:
	$(PYTHON) scripts/mutants.py run --prove --jobs $(MUTANT_JOBS)

clean:
	rm -rf build

# Jaworzno-RXDSP build targets

PYTHON ?= python3
MUTANT_JOBS ?= 4
export TMPDIR ?= /tmp

.PHONY: all lint elab test synth mutants clean

all: lint elab test

lint:
	scripts/lint.sh

elab:
	scripts/elab.sh

test:
	$(PYTHON) -m pytest -v -n auto dv/tests

synth:
	syn/synth_all.sh

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --known dv/mutants_known.tsv

clean:
	rm -rf build

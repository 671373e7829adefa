# Jaworzno-RXDSP build targets

PYTHON ?= python3
MUTANT_JOBS ?= 4
TEST_JOBS ?= auto
export TMPDIR ?= /tmp

.PHONY: all lint elab formal test test-full coverage synth pnr pnr-report pnr-retime gate mutants mutant-proofs clean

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
	$(PYTHON) -m pytest -v -n $(TEST_JOBS) --maxschedchunk 1 --durations 30 -m "not full_only" dv/tests

# Run every 144-lane top-level case on both builds and list the results per build (not run in CI)
test-full:
	$(PYTHON) dv/tests/simrun.py --builds vtop/n144_mlse vtop/n144_dfe
	$(PYTHON) -m pytest -v -n $(TEST_JOBS) --maxschedchunk 1 --durations 0 -m lanes144 dv/tests

# Merge the coverage files of the last make test, then check every module and cover point
coverage:
	$(PYTHON) scripts/coverage.py

synth:
	syn/synth_all.sh

# Lay out each unit with the stock flow, one at a time (not run in CI)
# A word of PNR_UNITS is a module and its parameters, joined by colons.
PNR_UNITS ?= jw_output:N_LANES=144 jw_front_est:N_LANES=16 jw_mlse_acs_wrap \
	jw_agc_baseline:N_LANES=16 jw_apb_regs:N_LANES=144:MON_EN=1 jw_level_est:N_LANES=16 \
	jw_dfe:N_LANES=16 jw_ffe_subfilter_wrap jw_mon_hist:N_LANES=16 \
	jw_monitor:N_LANES=16:MLSE_EN=1:HIST_EN=0 jw_cdr:N_LANES=16 jw_adc_front:N_LANES=16 \
	jw_ffe_adapt:N_LANES=16
PNR_CORES ?= 2
PNR_HOME ?= $(CURDIR)/build/pnr
PNR_RESUME ?= 0

# Clear the folders of each unit before its flow starts, so that no report of an earlier run is
# read, unless PNR_RESUME=1 continues a stopped run of the same revision. Every unit runs even
# after a failure, and the target fails at the end.
pnr:
	@mkdir -p $(PNR_HOME); failed=; \
	for job in $(PNR_UNITS); do \
	  unit=$${job%%:*}; params=$$(echo "$${job#$$unit}" | tr ':' ' '); \
	  variant=$$(echo "$$params" | tr -d ' =_' | tr 'A-Z' 'a-z'); variant=$${variant:-base}; \
	  stamp=$(PNR_HOME)/$$unit-$$variant.start; \
	  if [ "$(PNR_RESUME)" != 1 ] || [ ! -f $$stamp ]; then \
	    for folder in logs reports results objects; do rm -rf $(PNR_HOME)/$$folder/asap7/$$unit/$$variant; done; \
	    date >$$stamp; \
	  fi; \
	  echo "pnr: $$unit $$params -> $(PNR_HOME)/logs/asap7/$$unit/$$variant"; \
	  if ! $(MAKE) -C $(PNR_HOME) -f $$FLOW_HOME/Makefile --no-print-directory \
	    DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk PNR_UNIT=$$unit PNR_PARAMS="$$params" \
	    FLOW_VARIANT=$$variant NUM_CORES=$(PNR_CORES) \
	    YOSYS_EXE=$$(command -v yosys) OPENROAD_EXE=$$(command -v openroad) \
	    OPENSTA_EXE=$$(command -v sta) >$(PNR_HOME)/$$unit-$$variant.log 2>&1; then \
	    echo "pnr: $$unit $$params failed, see $(PNR_HOME)/$$unit-$$variant.log"; \
	    failed="$$failed $$job"; \
	  fi; \
	done; \
	$(PYTHON) syn/pnr/report.py $(PNR_HOME) $(PNR_UNITS) || failed="$$failed report"; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi

pnr-report:
	$(PYTHON) syn/pnr/report.py $(PNR_HOME) $(PNR_UNITS)

# Time the final layouts of PNR_UNITS again with the current constraints, both corners
pnr-retime:
	@failed=; \
	for job in $(PNR_UNITS); do \
	  unit=$${job%%:*}; params=$$(echo "$${job#$$unit}" | tr ':' ' '); \
	  variant=$$(echo "$$params" | tr -d ' =_' | tr 'A-Z' 'a-z'); variant=$${variant:-base}; \
	  echo "pnr-retime: $$unit $$params"; \
	  rm -f $(PNR_HOME)/reports/asap7/$$unit/$$variant/6_retime.rpt; \
	  $(MAKE) -C $(PNR_HOME) -f $$FLOW_HOME/Makefile --no-print-directory \
	    DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk PNR_UNIT=$$unit PNR_PARAMS="$$params" \
	    FLOW_VARIANT=$$variant NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$$(command -v openroad) \
	    RUN_SCRIPT=$(CURDIR)/syn/pnr/retime.tcl RUN_LOG_NAME_STEM=6_retime run \
	    >$(PNR_HOME)/$$unit-$$variant-retime.log 2>&1 || failed="$$failed $$job"; \
	done; \
	$(PYTHON) syn/pnr/report.py --retime $(PNR_HOME) $(PNR_UNITS) || failed="$$failed report"; \
	if [ -n "$$failed" ]; then echo "pnr-retime: failed:$$failed"; exit 1; fi

# Synthesize the 16-lane block and simulate the netlist in Icarus (not run in CI)
gate:
	$(PYTHON) dv/gate/run_gate.py

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --known dv/mutants_known.tsv

# Prove the equivalent mutants with eqy (not run in CI)
mutant-proofs:
	$(PYTHON) scripts/mutants.py run --prove --jobs $(MUTANT_JOBS)

clean:
	rm -rf build

# Esker-AIA. Every target runs from the repository root; outputs go under $(BUILD_DIR).
#   make lint   [CONFIG=tensor|bringup|all]  Verilator -Wall, slang, Verible format check
#   make elab   [CONFIG=...]                 Yosys: no latch, loop, undriven or multiple driver
#   make test   [CONFIG=...] [TESTS=a,b] [JOBS=n]  the tests in dv/tests.list on n CPU slots
#                                            (default nproc)
#   make soak   [CONFIG=...] [SOAK_SEEDS=a-b] [SOAK_TXNS=n] [JOBS=n]  the random test over many
#                                            seeds (not in CI); prints the checked transactions
#   make coverage [COV_HOLES=n]              RTL line and branch coverage (90%) and the test
#                                            plan's cover points, from the coverage database of
#                                            the last make test; the n largest holes per unit
#   make formal                              the SymbiYosys proofs in dv/formal/*.sby
#   make mutants [JOBS=n] [MUTANTS=m01,m02]  each deliberate test bug of dv/mutants/mutants.tsv
#                                            on a copy against its test, two CPU slots a row;
#                                            reads the equivalence proofs' results of make formal
#   make synth  [CONFIG=...]                 ASAP7 synthesis (OpenROAD flow), slow-corner timing
#   make pnr    [PNR_UNITS="i_aplic ..."]    ASAP7 layout of the bring-up configuration, unit by
#                                            unit (OpenROAD flow; not in CI, hours)
#   make gate                                the bring-up netlist in Icarus: all-X reset and
#                                            smoke test (not in CI)
#   make clean                               remove the outputs of these targets

CONFIG    ?= all
TESTS     ?=
MUTANTS   ?=
PNR_UNITS ?=
JOBS      ?=
BUILD_DIR ?= build
PYTHON    ?= python3
# make soak: seeds 1..40 of the random test at each configuration, SOAK_TXNS stimulus
# transactions per run, the run-time plusargs SOAK_PLUSARGS (the strict line rule), one hour per
# run at most.
SOAK_SEEDS    ?= 1-40
SOAK_TXNS     ?= 30000
SOAK_PLUSARGS ?= +strict_lines
# make coverage: how many of the largest uncovered areas of each unit it lists.
COV_HOLES     ?= 10
export BUILD_DIR

.PHONY: help lint elab test soak coverage formal mutants synth clean
.PHONY: pnr gate

help:
	@sed -n 's/^#   //p' Makefile

lint:
	bash lint/lint.sh $(CONFIG)

elab:
	bash lint/elab.sh $(CONFIG)

test:
	$(PYTHON) dv/run_tests.py --config $(CONFIG) --tests "$(TESTS)" --build-dir $(BUILD_DIR)/test \
	  $(if $(JOBS),--jobs $(JOBS))

soak:
	$(PYTHON) dv/run_tests.py --config $(CONFIG) --tests random --soak --seeds $(SOAK_SEEDS) \
	  --plusarg +txns=$(SOAK_TXNS) $(addprefix --plusarg ,$(SOAK_PLUSARGS)) --timeout 3600 \
	  --build-dir $(BUILD_DIR)/soak $(if $(JOBS),--jobs $(JOBS))

coverage:
	$(PYTHON) dv/run_coverage.py --db $(BUILD_DIR)/test/coverage.dat --holes $(COV_HOLES) \
	  --annotate $(BUILD_DIR)/coverage/annotate

formal:
	bash dv/run_formal.sh

mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build-dir $(BUILD_DIR)/mutants --timeout 900 \
	  --formal-dir $(BUILD_DIR)/formal \
	  $(if $(JOBS),--jobs $(JOBS)) $(if $(MUTANTS),--ids $(MUTANTS))

synth:
	bash syn/synth.sh $(CONFIG)

pnr:
	bash syn/pnr.sh $(PNR_UNITS)

gate:
	bash dv/gate/run_gate.sh

clean:
	rm -rf $(BUILD_DIR)/lint $(BUILD_DIR)/elab $(BUILD_DIR)/test $(BUILD_DIR)/formal \
	       $(BUILD_DIR)/synth $(BUILD_DIR)/soak $(BUILD_DIR)/coverage $(BUILD_DIR)/mutants

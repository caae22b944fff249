# Esker-AIA. Every target runs from the repository root; outputs go under $(BUILD_DIR).
#   make lint   [CONFIG=tensor|bringup|all]  Verilator -Wall, slang, Verible format check
#   make elab   [CONFIG=...]                 Yosys: no latch, loop, undriven or multiple driver
#   make test   [CONFIG=...] [TESTS=a,b]     the tests in dv/tests.list
#   make formal                              the SymbiYosys proofs in dv/formal/*.sby
#   make synth  [CONFIG=...]                 ASAP7 synthesis (OpenROAD flow), slow-corner timing
#   make clean                               remove the outputs of these targets

CONFIG    ?= all
TESTS     ?=
BUILD_DIR ?= build
PYTHON    ?= python3
export BUILD_DIR

.PHONY: help lint elab test formal synth clean

help:
	@sed -n 's/^#   //p' Makefile

lint:
	bash lint/lint.sh $(CONFIG)

elab:
	bash lint/elab.sh $(CONFIG)

test:
	$(PYTHON) dv/run_tests.py --config $(CONFIG) --tests "$(TESTS)" --build-dir $(BUILD_DIR)/test

formal:
	bash dv/run_formal.sh

synth:
	bash syn/synth.sh $(CONFIG)

clean:
	rm -rf $(BUILD_DIR)/lint $(BUILD_DIR)/elab $(BUILD_DIR)/test $(BUILD_DIR)/formal \
	       $(BUILD_DIR)/synth

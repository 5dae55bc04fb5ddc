# Imabari-PCS build and test targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

TOP_F := rtl/imb_top.f

SIM_TESTS := $(patsubst dv/tests/%/files.f,%,$(wildcard dv/tests/*/files.f))
PY_TESTS := $(patsubst dv/tests/%/test.py,%,$(wildcard dv/tests/*/test.py))
ALL_TESTS := $(sort $(SIM_TESTS) $(PY_TESTS))

.PHONY: all lint elab test formal mutants synth-eng synth pnr clean $(addprefix test-,$(ALL_TESTS))

all: lint elab test formal

# lint every shipped file list
lint:
	dv/scripts/lint $(TOP_F)

# elaborate with Yosys and reject latches, loops and bad drivers
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

test:
	@export TEST_RUN_ID=$$$$-$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(ALL_TESTS)); \
	dv/scripts/summary $(BUILD) $(ALL_TESTS)

$(addprefix test-,$(ALL_TESTS)): test-%:
	@dv/scripts/run_test $* $(BUILD)

# prove the properties under formal/ (the .sby files expect to run two levels below the root)
FORMAL_SBY := $(wildcard formal/*/*.sby)
formal:
	mkdir -p build/formal
	@fail=0; for sby in $(FORMAL_SBY); do \
	  name=$$(basename $$sby .sby); \
	  echo "[formal] $$name"; \
	  if (cd build/formal && sby -f -d $$name ../../$$sby >$$name.log 2>&1); then \
	    echo "[formal] $$name PASS"; \
	  else \
	    echo "[formal] $$name FAIL (see build/formal/$$name.log)"; fail=1; \
	  fi; \
	done; exit $$fail

# synthesize and time the engine and the CORDIC alone
synth-eng:
	syn/eng/synth.sh imb_eng $(BUILD)/syn_eng
	syn/eng/synth.sh imb_cordic $(BUILD)/syn_eng

# synthesize the whole chip and time it at the slow corner
synth:
	syn/synth.sh $(BUILD)/syn

# lay out the chip unit by unit and check each layout (outside CI)
pnr:
	syn/orfs/pnr.sh $(BUILD)/pnr $(PNR_UNITS)

# apply the mutant table to copies of the tree
mutants:
	dv/mutants/run

clean:
	rm -rf $(BUILD)

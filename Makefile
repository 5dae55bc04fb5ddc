# Imabari-PCS build and test targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

# one object cache for every simulator build and mutant of this build folder
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

TOP_F := rtl/imb_top.f

# A folder with a file named reported holds cases that are reported and not
# required, and runs under make report instead of make test.
REPORT_TESTS := $(patsubst dv/tests/%/reported,%,$(wildcard dv/tests/*/reported))
SIM_TESTS := $(filter-out $(REPORT_TESTS),$(patsubst dv/tests/%/files.f,%,$(wildcard dv/tests/*/files.f)))
PY_TESTS := $(filter-out $(REPORT_TESTS),$(patsubst dv/tests/%/test.py,%,$(wildcard dv/tests/*/test.py)))
ALL_TESTS := $(sort $(SIM_TESTS) $(PY_TESTS))

.PHONY: all lint elab test report coverage formal mutants synth-eng synth netlist-x netlist-top pnr clean \
	$(addprefix test-,$(ALL_TESTS) $(REPORT_TESTS))

all: lint elab test formal

# lint every shipped file list
lint:
	dv/scripts/lint $(TOP_F)

# elaborate with Yosys and reject latches, loops and bad drivers
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# run every line of every runs file as its own job, the longest first
test:
	@mkdir -p $(BUILD)
	@dv/scripts/test_jobs $(BUILD) $(ALL_TESTS) >$(BUILD)/jobs.mk
	@export TEST_RUN_ID=$$$$-$$(date +%s); start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) -f $(BUILD)/jobs.mk jobs; \
	dv/scripts/summary $(BUILD) $$start $(ALL_TESTS)

# run the reported cases, outside CI
report:
	@mkdir -p $(BUILD)
	@dv/scripts/test_jobs $(BUILD) $(REPORT_TESTS) >$(BUILD)/jobs-report.mk
	@export TEST_RUN_ID=$$$$-$$(date +%s); start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) -f $(BUILD)/jobs-report.mk jobs; \
	dv/scripts/summary $(BUILD) $$start $(REPORT_TESTS)

$(addprefix test-,$(ALL_TESTS) $(REPORT_TESTS)): test-%:
	@mkdir -p $(BUILD)
	@dv/scripts/test_jobs $(BUILD) $* >$(BUILD)/jobs-$*.mk
	@export TEST_RUN_ID=$$$$-$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) -f $(BUILD)/jobs-$*.mk jobs

# COV=1 builds every simulator with line, branch and cover point counting,
# and is the default when coverage is asked for in the same command
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
COV ?= 1
endif
ifeq ($(COV),1)
test report $(addprefix test-,$(ALL_TESTS) $(REPORT_TESTS)): export COV_FLAGS = --coverage-line --coverage-user -f dv/coverage/imb_cov.f
endif

# merge the coverage of the last make COV=1 test and check it
coverage:
	dv/coverage/report $(BUILD) $(SIM_TESTS)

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

# run the netlist of make synth from X, and through the host trip test
netlist-x:
	syn/netlist_x/run.sh $(BUILD)/syn/netlist.v $(BUILD)/netlist_x

netlist-top:
	syn/netlist_top/run.sh $(BUILD)/syn/netlist.v $(BUILD)/netlist_top

# lay out the chip unit by unit and check each layout (outside CI)
pnr:
	syn/orfs/pnr.sh $(BUILD)/pnr $(PNR_UNITS)

# apply the mutant table to copies of the tree
mutants:
	JOBS=$(JOBS) BUILD=$(BUILD) dv/mutants/run

clean:
	rm -rf $(BUILD)

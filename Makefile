# Imabari-PCS build and test targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

TOP_F := rtl/imb_top.f

SIM_TESTS := $(patsubst dv/tests/%/files.f,%,$(wildcard dv/tests/*/files.f))
PY_TESTS := $(patsubst dv/tests/%/test.py,%,$(wildcard dv/tests/*/test.py))
ALL_TESTS := $(sort $(SIM_TESTS) $(PY_TESTS))

.PHONY: all lint elab test clean $(addprefix test-,$(ALL_TESTS))

all: lint elab test

# lint every shipped file list
lint:
	dv/scripts/lint $(TOP_F)

# elaborate with Yosys and reject latches, loops and bad drivers
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

test:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(ALL_TESTS)); \
	dv/scripts/summary $(BUILD) $(ALL_TESTS)

$(addprefix test-,$(ALL_TESTS)): test-%:
	@dv/scripts/run_test $* $(BUILD)

clean:
	rm -rf $(BUILD)

SHELL := /bin/bash
TOP := ime_top
FILES := rtl/ime.f
BUILD_DIR ?= build
export TMPDIR ?= /tmp

# Verilator's C++ builds go through ccache where it is installed
OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1

.PHONY: all lint elab test coverage formal mutants synth pnr gls power model clean

all: lint elab test

lint:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(FILES)
	slang --top $(TOP) -f $(FILES) -Wextra --error-limit=50

# The committed gate bits table must equal the one built from the RTL
elab:
	mkdir -p $(BUILD_DIR)
	yosys -q -l $(BUILD_DIR)/elab.log -c syn/elab.tcl
	GATE_BITS=$(BUILD_DIR)/gate_bits.txt yosys -q -l $(BUILD_DIR)/gate_bits.log -c syn/gate_bits.tcl
	diff -u dv/tests/cases/gate_bits.txt $(BUILD_DIR)/gate_bits.txt || \
	  { echo "dv/tests/cases/gate_bits.txt is stale, copy $(BUILD_DIR)/gate_bits.txt over it"; exit 1; }

test:
	BUILD_DIR=$(BUILD_DIR) dv/run_tests.sh $(TEST) $(SEED)

# Tests on benches built with line and covergroup coverage, then the report per unit
coverage:
	COVERAGE=1 BUILD_DIR=$(BUILD_DIR)/coverage dv/run_tests.sh $(TEST) $(SEED); status=$$?; \
	dv/coverage.py $(BUILD_DIR)/coverage $(TEST) $(SEED) && exit $$status

formal:
	BUILD_DIR=$(BUILD_DIR) formal/run.sh

mutants:
	BUILD_DIR=$(BUILD_DIR) MUTANTS=$(MUTANTS) dv/mutants/run.sh $(MUTANT)

synth:
	BUILD_DIR=$(BUILD_DIR) UNITS="$(UNITS)" syn/run.sh

pnr:
	BUILD_DIR=$(BUILD_DIR) PNR_UNITS="$(PNR_UNITS)" pnr/run.sh

gls:
	BUILD_DIR=$(BUILD_DIR) pnr/gls.sh

power:
	BUILD_DIR=$(BUILD_DIR) pnr/power.sh

MODELS := line_order line_order_two_lines rmw_order key_switch

# Two lines fit the time only without forwarding
model:
	mkdir -p $(BUILD_DIR)/model
	sed -e 's/^  LINES: 1;/  LINES: 2;/' -e 's/^  FORWARDING: true;/  FORWARDING: false;/' \
	  murphi/line_order.m > $(BUILD_DIR)/model/line_order_two_lines.m
	[ $$(grep -c -e '^  LINES: 2;' -e '^  FORWARDING: false;' $(BUILD_DIR)/model/line_order_two_lines.m) = 2 ]
	for m in $(MODELS); do \
	  src=murphi/$$m.m; [ -f $$src ] || src=$(BUILD_DIR)/model/$$m.m; \
	  rumur --output $(BUILD_DIR)/model/$$m.c $$src && \
	  cc -O2 -mcx16 -o $(BUILD_DIR)/model/$$m $(BUILD_DIR)/model/$$m.c -lpthread && \
	  $(BUILD_DIR)/model/$$m || exit 1; \
	done

clean:
	rm -rf $(BUILD_DIR)

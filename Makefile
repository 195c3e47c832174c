# Burnisher-CP

include tools/tools.mk

BUILD_DIR ?= build
export BUILD_DIR

RTL_F     := rtl/bcp.f
TOP       := bcp_top
UNIT_RUNS := $(sort $(wildcard dv/unit/*/runs))
TOP_RUNS  := $(wildcard dv/top/runs)
ALL_RUNS  := $(UNIT_RUNS) $(TOP_RUNS)

.PHONY: all lint test test-sim test-vl elab unit coverage formal mutants synth pnr clean

all: lint test elab

lint:
	verilator --lint-only -Wall -Irtl -f $(RTL_F) --top-module $(TOP) rtl/bcp_lint.vlt
	slang --top $(TOP) -Irtl -f $(RTL_F) -Weverything --suppress-warnings rtl/bcp_ram_1p.v

test: test-sim test-vl

test-sim:
	dv/run_suite sim $(ALL_RUNS)

test-vl:
	dv/run_suite vl $(ALL_RUNS)

# one bench alone: make unit U=link_rx
unit:
	dv/run_suite sim dv/unit/$(U)/runs
	dv/run_suite vl dv/unit/$(U)/runs

elab:
	$(call SYNTH_LINT,$(TOP),$(RTL_F))

clean:
	rm -rf $(BUILD_DIR)

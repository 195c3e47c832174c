# Burnisher-CP

include tools/tools.mk

BUILD_DIR ?= build
export BUILD_DIR

RTL_F     := rtl/bcp.f
TOP       := bcp_top
BENCHES   := $(sort $(patsubst dv/unit/%/runs,%,$(wildcard dv/unit/*/runs))) \
             $(if $(wildcard dv/top/runs),top)
RUNS_OF    = $(if $(filter top,$(1)),dv/top/runs,dv/unit/$(1)/runs)
RESULTS   := $(BUILD_DIR)/results

.PHONY: all ci lint test elab unit coverage formal mutants synth pnr clean tools-check header-check

all: lint test elab

ci: lint test elab coverage formal mutants

tools-check:
	@for command in $(TOOL_COMMANDS); do \
	  command -v $$command >/dev/null 2>&1 || { echo "missing tool: $$command"; exit 1; }; \
	done

# both shipped builds: behavioral memories, and the ASAP7 macros behind the wrappers
lint: header-check
	verilator --lint-only -Wall -Irtl rtl/bcp_lint.vlt -f $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall -Irtl rtl/bcp_lint.vlt -DBCP_ASAP7_MACROS syn/bcp_macros_bb.v -f $(RTL_F) --top-module $(TOP)
	slang --quiet --top $(TOP) -f $(RTL_F)
	slang --quiet --top $(TOP) -DBCP_ASAP7_MACROS syn/bcp_macros_bb.v -f $(RTL_F)

header-check:
	@mkdir -p $(BUILD_DIR)
	gcc -std=c99 -Wall -Wextra -Werror -Iinclude -o $(BUILD_DIR)/header_check dv/unit/control/header_check.c
	$(BUILD_DIR)/header_check

# every bench under the simulator and under Verilator, one make job each
test: $(foreach b,$(BENCHES),$(RESULTS)/sim.$(b) $(RESULTS)/vl.$(b))
	@cat $^ | grep -E '^(PASS|FAIL|KNOWN)' | sort | uniq -c | sed 's/^ *//' ; \
	passed=$$(cat $^ | grep -c '^PASS'); failed=$$(cat $^ | grep -c '^FAIL'); \
	known=$$(cat $^ | grep -c '^KNOWN'); \
	echo "test: $$passed passed, $$failed failed, $$known known issues"; \
	[ $$failed -eq 0 ]

$(RESULTS)/sim.%: FORCE
	@mkdir -p $(RESULTS)
	-@dv/run_suite sim $(call RUNS_OF,$*) >$@ 2>&1; cat $@

$(RESULTS)/vl.%: FORCE
	@mkdir -p $(RESULTS)
	-@VL_COVERAGE="--coverage-line --coverage-user" dv/run_suite vl $(call RUNS_OF,$*) >$@ 2>&1; cat $@

FORCE:

# one bench alone: make unit U=link_rx
unit:
	dv/run_suite sim $(call RUNS_OF,$(U))
	dv/run_suite vl $(call RUNS_OF,$(U))

elab:
	$(call SYNTH_LINT,$(TOP),$(RTL_F))

clean:
	rm -rf $(BUILD_DIR)

# line and branch coverage of the rtl, from the Verilator runs of make test
coverage: test
	@mkdir -p build/coverage
	dv/coverage_report dv/coverage_exclusions.txt 90 $(BUILD_DIR)/coverage/*.dat

mutants:
	dv/mutants/run

# every task of every formal/*/*.sby, one line each; anything but PASS fails.
# make -j runs the tasks side by side. sby resolves [files] from its working
# directory, so it runs in the .sby file's own directory when the first listed
# file is found there, and in the repository root otherwise.
FORMAL_SBY  := $(sort $(wildcard formal/*/*.sby))
FORMAL_RUNS  = $(foreach f,$(FORMAL_SBY),$(foreach t,$(or $(shell sby --dumptasks $(f) 2>/dev/null),-), \
               $(BUILD_DIR)/formal/$(subst /,.,$(patsubst formal/%.sby,%,$(f))).$(t).result))

formal: $(FORMAL_RUNS)
	@command -v sby >/dev/null 2>&1 || { echo "FAIL formal: sby not found"; exit 1; }
	@[ -n "$(FORMAL_SBY)" ] || { echo "FAIL formal: no formal/*/*.sby files"; exit 1; }
	@cat $(FORMAL_RUNS); \
	count=$$(cat $(FORMAL_RUNS) | wc -l); passed=$$(cat $(FORMAL_RUNS) | grep -c '^PASS '); \
	echo "formal: $$passed passed, $$((count - passed)) failed"; \
	[ $$passed -eq $$count ]

$(BUILD_DIR)/formal/%.result: FORCE
	@mkdir -p $(BUILD_DIR)/formal
	@set -- $(subst ., ,$*); file=formal/$$1/$$2.sby; task=$${3#-}; \
	work=$(abspath $(BUILD_DIR))/formal/$*; start=$$(date +%s); \
	first=$$(sed -n '/^\[files\]/{n;p;q}' $$file | awk '{print $$NF}'); \
	home=.; [ -e "$$(dirname $$file)/$$first" ] && home=$$(dirname $$file); \
	(cd $$home && timeout 1800 sby -f -d $$work $(CURDIR)/$$file $$task) >$$work.log 2>&1; \
	rc=$$?; status=$$(awk '{print $$1; exit}' $$work/status 2>/dev/null); \
	[ $$rc -eq 124 ] && status=TIMEOUT; \
	echo "$${status:-ERROR} $$1/$$2$${task:+ $$task} ($$(( $$(date +%s) - start )) s)" >$@

# full design with the hierarchy kept per unit, then each unit under 40,000
# cells through layout and both equivalence checks
synth: impl-synth

pnr: impl-pnr

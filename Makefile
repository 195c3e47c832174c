# Burnisher-CP

include tools/tools.mk

BUILD_DIR ?= build
export BUILD_DIR

# each job of make ci leaves its wall, user and system seconds beside its result, in FILE.time
SHELL := bash
export TIMEFORMAT := %R %U %S

RTL_F     := rtl/bcp.f
TOP       := bcp_top
PULSE_F   := rtl/bcp_pulse.f
PULSE_TOP := bcp_pulse_top
BENCHES   := $(sort $(patsubst dv/unit/%/runs,%,$(wildcard dv/unit/*/runs))) \
             $(if $(wildcard dv/top/runs),top) $(if $(wildcard dv/chain/runs),chain) \
             $(if $(wildcard dv/pulse/runs),pulse) $(if $(wildcard dv/system/runs),system)
RUNS_OF    = $(if $(filter top chain pulse system,$(1)),dv/$(1)/runs,dv/unit/$(1)/runs)
RESULTS   := $(BUILD_DIR)/results

.PHONY: all ci lint test elab unit coverage formal mutants synth unit-drivers pnr clean tools-check \
        header-check job-times

all: lint test elab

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
	verilator --lint-only -Wall -Irtl rtl/bcp_lint.vlt -f $(PULSE_F) --top-module $(PULSE_TOP)
	verilator --lint-only -Wall -Irtl rtl/bcp_lint.vlt -DBCP_ASAP7_MACROS syn/bcp_macros_bb.v -f $(PULSE_F) --top-module $(PULSE_TOP)
	slang --quiet --top $(PULSE_TOP) -f $(PULSE_F)
	slang --quiet --top $(PULSE_TOP) -DBCP_ASAP7_MACROS syn/bcp_macros_bb.v -f $(PULSE_F)

header-check:
	@mkdir -p $(BUILD_DIR)
	gcc -std=c99 -Wall -Wextra -Werror -Iinclude -o $(BUILD_DIR)/header_check dv/unit/control/header_check.c
	$(BUILD_DIR)/header_check

# every run line under the simulator and under Verilator, one make job each. The Verilator build
# of a bench is shared by its runs. A run whose file holds no result or no summary line fails.
RUN_NAMES   = $(shell awk '$$1 !~ /^\#/ && NF { print ($$1 == "known" ? $$3 : $$1) }' \
                $(call RUNS_OF,$(1)))
RUN_BENCHES := $(filter top,$(BENCHES)) $(filter-out top,$(BENCHES))
RUNS        := $(foreach b,$(RUN_BENCHES),$(addprefix $(b)/,$(call RUN_NAMES,$(b))))
VL_BUILDS   := $(addprefix $(RESULTS)/vl-build.,$(RUN_BENCHES))
VL_RESULTS  := $(addprefix $(RESULTS)/vl/,$(RUNS))
SIM_RESULTS := $(addprefix $(RESULTS)/sim/,$(RUNS))
VL_COVERED  := VL_COVERAGE="--coverage-line --coverage-user"

test: $(VL_BUILDS) $(VL_RESULTS) $(SIM_RESULTS)
	@for file in $^; do \
	  grep -E '^(PASS|FAIL|KNOWN)' $$file; \
	  grep -qE '^(sim|vl): [0-9]+ passed' $$file && \
	    { [ -z "$${file##*/vl-build.*}" ] || grep -qE '^(PASS|FAIL|KNOWN)' $$file; } || \
	    echo "FAIL $${file#$(RESULTS)/} (no result, see $$file)"; \
	done >$(RESULTS)/test.txt; \
	sort $(RESULTS)/test.txt | uniq -c | sed 's/^ *//' ; \
	passed=$$(grep -c '^PASS' $(RESULTS)/test.txt); failed=$$(grep -c '^FAIL' $(RESULTS)/test.txt); \
	known=$$(grep -c '^KNOWN' $(RESULTS)/test.txt); \
	echo "test: $$passed passed, $$failed failed, $$known known issues"; \
	[ $$failed -eq 0 ]

$(RESULTS)/vl-build.%: FORCE
	@mkdir -p $(RESULTS)
	-@rm -f $(BUILD_DIR)/vl/$*/Vtb; \
	{ time VL_BUILD=only $(VL_COVERED) dv/run_suite vl $(call RUNS_OF,$*) >$@ 2>&1; } 2>$@.time; \
	grep '^FAIL' $@ || true

$(foreach r,$(RUNS),$(eval $(RESULTS)/vl/$(r): $(RESULTS)/vl-build.$(patsubst %/,%,$(dir $(r)))))

$(RESULTS)/vl/%: FORCE
	@mkdir -p $(@D)
	-@{ time VL_BUILD=skip RUN_ONLY=$(notdir $*) $(VL_COVERED) dv/run_suite vl \
	  $(call RUNS_OF,$(patsubst %/,%,$(dir $*))) >$@ 2>&1; } 2>$@.time; \
	grep -E '^(PASS|FAIL|KNOWN)' $@ || cat $@

# the first run of a bench without a random start fills the simulator's cache for the others
FIRST_RUN = $(shell awk '$$1 !~ /^\#/ && NF && !/@random_init/ { print ($$1 == "known" ? $$3 : $$1); exit }' \
              $(call RUNS_OF,$(1)))
define SIM_AFTER_FIRST
$(addprefix $(RESULTS)/sim/$(1)/,$(filter-out $(2),$(call RUN_NAMES,$(1)))): $(if $(2),$(RESULTS)/sim/$(1)/$(2))
endef
$(foreach b,$(RUN_BENCHES),$(eval $(call SIM_AFTER_FIRST,$(b),$(call FIRST_RUN,$(b)))))

$(RESULTS)/sim/%: FORCE
	@mkdir -p $(@D)
	-@{ time RUN_ONLY=$(notdir $*) dv/run_suite sim $(call RUNS_OF,$(patsubst %/,%,$(dir $*))) >$@ 2>&1; } \
	  2>$@.time; grep -E '^(PASS|FAIL|KNOWN)' $@ || cat $@

FORCE:

# one bench alone: make unit U=link_rx
unit:
	dv/run_suite sim $(call RUNS_OF,$(U))
	dv/run_suite vl $(call RUNS_OF,$(U))

elab:
	$(call SYNTH_LINT,$(TOP),$(RTL_F))
	$(call SYNTH_LINT,$(PULSE_TOP),$(PULSE_F))

clean:
	rm -rf $(BUILD_DIR)

# line and branch coverage of the rtl, from the Verilator runs of make test
coverage: $(VL_RESULTS)
	@mkdir -p build/coverage
	dv/coverage_report dv/coverage_exclusions.txt 90 $(BUILD_DIR)/coverage/*.dat

# one make job per mutant row, those with a note first, because they run their whole bench
MUTANT_IDS     := $(shell awk -F'\t' '$$1 !~ /^\#/ && NF { print (NF > 7 ? 0 : 1), $$1 }' \
                    dv/mutants/mutants.tsv | sort -s -k1,1 | cut -d' ' -f2)
MUTANT_RESULTS := $(patsubst %,$(BUILD_DIR)/mutants/%.result,$(MUTANT_IDS))

mutants: $(MUTANT_RESULTS)
	dv/mutants/run --summary $^

$(BUILD_DIR)/mutants/%.result: FORCE
	@mkdir -p $(@D)
	-@{ time dv/mutants/run $* >$@ 2>$(@:.result=.log); } 2>$@.time; head -1 $@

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
	{ time { (cd $$home && timeout 3600 sby -f -d $$work $(CURDIR)/$$file $$task) >$$work.log 2>&1; }; } \
	  2>$@.time; rc=$$?; status=$$(awk '{print $$1; exit}' $$work/status 2>/dev/null); \
	[ $$rc -eq 124 ] && status=TIMEOUT; \
	echo "$${status:-ERROR} $$1/$$2$${task:+ $$task} ($$(( $$(date +%s) - start )) s)" >$@

# make -j starts jobs in the order of this list. With the records of an earlier run in
# .ci/job-times.txt (written by make job-times) the jobs go longest first, and jobs the records
# do not name go ahead of them. Without it the Verilator builds come first, because the runs wait
# for them, then the formal tasks, the mutant rows with a note (they run their whole bench, and
# most end in a proof), the top-level runs and the rest.
JOB_TIMES := .ci/job-times.txt
TOP_RUNS  := $(filter $(RESULTS)/vl/top/% $(RESULTS)/sim/top/%,$(VL_RESULTS) $(SIM_RESULTS))
NOTED     := $(filter $(patsubst %,$(BUILD_DIR)/mutants/%.result,$(shell awk -F'\t' \
               '$$1 !~ /^\#/ && NF > 7 { print $$1 }' dv/mutants/mutants.tsv)),$(MUTANT_RESULTS))
JOBS      := $(VL_BUILDS) $(FORMAL_RUNS) $(NOTED) $(TOP_RUNS) \
             $(filter-out $(NOTED) $(TOP_RUNS),$(MUTANT_RESULTS) $(VL_RESULTS) $(SIM_RESULTS))
ORDERED   := $(if $(wildcard $(JOB_TIMES)),$(shell printf '%s\n' $(JOBS) | awk -v root=$(BUILD_DIR)/ \
               'NR == FNR { if ($$1 !~ /^\#/) cpu[$$3] = $$2; next } \
                { job = substr($$0, length(root) + 1); print (job in cpu ? cpu[job] : "inf"), FNR, $$0 }' \
               $(JOB_TIMES) - | sort -k1,1gr -k2,2n | cut -d' ' -f3),$(JOBS))

ci: $(ORDERED) lint test elab coverage formal mutants

# wall and cpu seconds of every job of the last run, longest first
job-times:
	@{ echo "# wall and cpu seconds of each job of one make ci run, written by make job-times"; \
	  find $(RESULTS) $(BUILD_DIR)/mutants/*.time $(BUILD_DIR)/formal/*.time -name '*.time' 2>/dev/null \
	    -exec awk -v root=$(BUILD_DIR)/ 'NF == 3 { printf "%s %.1f %s\n", $$1, $$2 + $$3, \
	      substr(FILENAME, length(root) + 1, length(FILENAME) - length(root) - 5) }' {} + | \
	  sort -k2,2gr; } >$(BUILD_DIR)/job-times.txt
	@awk '!/^#/ { cpu += $$2; jobs++ } END { printf "job times: %d jobs, %.0f cpu seconds\n", jobs, cpu }' \
	  $(BUILD_DIR)/job-times.txt
	@sed -n '2,11p' $(BUILD_DIR)/job-times.txt

# full design with the hierarchy kept per unit, then each unit under 40,000
# cells through layout and both equivalence checks
synth: impl-synth

# driver table of the unit constraints, from the timing startpoints of every unit input in the
# netlist of make synth
unit-drivers:
	@mkdir -p $(BUILD_DIR)/impl
	UNIT_DRIVERS_NETLIST=$(BUILD_DIR)/impl/synth/$(TOP)/$(TOP).v sta -no_splash -exit syn/unit_drivers.tcl \
	  > $(BUILD_DIR)/impl/unit_drivers.log 2>&1 || { tail -20 $(BUILD_DIR)/impl/unit_drivers.log; exit 1; }
	@tail -1 $(BUILD_DIR)/impl/unit_drivers.log

pnr: impl-pnr

# synthesis, layout and equivalence of the units (make synth, make pnr)

IMPL_DIR   := $(or $(BUILD_DIR),build)/impl
IMPL_ROOT  := $(CURDIR)
IMPL_CORES ?= 4
IMPL_UNITS := bcp_control bcp_link_rx bcp_link_align bcp_tower_map bcp_sum_engine \
              bcp_decision bcp_jet bcp_energy bcp_object_sel bcp_out_format bcp_readout_pipe bcp_derand bcp_strip_map \
              bcp_shape bcp_pileup bcp_side_merge bcp_side_align

# The control unit, the derandomizer, the readout pipeline, the decision
# engine, the jet finder, the strip mapper and the pile-up unit are laid out
# whole, as is every smaller unit. The mapper is laid out at a reduced size (syn/reduced.mk), and
# its full netlist is only checked.
include syn/reduced.mk
include syn/units.mk
PNR_UNITS  ?= bcp_link_rx bcp_control bcp_out_format bcp_sum_engine bcp_object_sel bcp_link_align \
              bcp_energy bcp_jet bcp_derand bcp_readout_pipe bcp_decision bcp_tower_map.pos76 \
              bcp_shape bcp_strip_map bcp_pileup bcp_side_merge bcp_side_align bcp_pulse_top

# file list and constraint file of a unit: those of Burnisher-CP unless syn/units.mk names others
UNIT_FILES_OF = $(or $(UNIT_FILES.$(call UNIT_MODULE,$(1))),$(RTL_F))
UNIT_SDC_OF   = $(or $(UNIT_SDC.$(call UNIT_MODULE,$(1))),syn/bcp.sdc)

ASAP7_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
              INVBUF_RVT_SS_nldm_220122.lib.gz AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
              SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib) \
              $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/, \
              fakeram7_256x256.lib fakeram7_64x256.lib fakeram_256x64.lib fakeregfile_128x64.lib fakeregfile_64x64.lib)

.PHONY: impl-synth impl-synth-pulse impl-pnr

impl-synth: impl-synth-pulse
	@mkdir -p $(IMPL_DIR)/synth
	SYNTH_THREADS=$(IMPL_CORES) gatesyn tools/synth.tcl $(TOP) $(RTL_F) $(IMPL_DIR)/synth/$(TOP) \
	  $(IMPL_UNITS) > $(IMPL_DIR)/synth/$(TOP).log 2>&1
	python3 tools/impl_report.py synth $(IMPL_DIR)/synth/$(TOP)

impl-synth-pulse:
	@mkdir -p $(IMPL_DIR)/synth
	SYNTH_THREADS=$(IMPL_CORES) SYNTH_SDC=$(call UNIT_SDC_OF,$(PULSE_TOP)) gatesyn tools/synth.tcl $(PULSE_TOP) \
	  $(PULSE_F) $(IMPL_DIR)/synth/$(PULSE_TOP) $(PULSE_UNITS) > $(IMPL_DIR)/synth/$(PULSE_TOP).log 2>&1
	python3 tools/impl_report.py synth $(IMPL_DIR)/synth/$(PULSE_TOP)

# units checked from reset (rst_n low for two cycles) rather than from any
# power-up, and synthesized from provable rewrites only
EQUIV_RESET_UNITS ?= bcp_derand
EQUIV_RESET_OF     = $(if $(filter $(1),$(EQUIV_RESET_UNITS)),rst_n)
PROVABLE_OF        = $(if $(filter $(1),$(EQUIV_RESET_UNITS)),1,0)
export EQUIV_THREADS = $(IMPL_CORES)

# units without a layout still get their synthesized netlist checked
EQUIV_UNITS ?= $(filter-out $(PNR_UNITS),$(IMPL_UNITS))

impl-pnr: $(foreach u,$(PNR_UNITS),$(IMPL_DIR)/unit/$(u)/result.txt) \
          $(foreach u,$(EQUIV_UNITS),$(IMPL_DIR)/equiv/$(u)/result.txt) \
          $(IMPL_DIR)/gate/reset.txt $(IMPL_DIR)/gate/top.txt $(IMPL_DIR)/gate/pulse.txt
	@cat $^; passed=$$(grep -c '^PASS' $^ | awk -F: '{s+=$$NF} END {print s}'); \
	echo "pnr: $$passed passed, $$(( $(words $^) - passed )) failed"; \
	[ $$passed -eq $(words $^) ]

# A reduced build is named MODULE.SIZE and sets the top parameters listed in
# UNIT_PARAMETERS.MODULE.SIZE.
UNIT_MODULE = $(firstword $(subst ., ,$(1)))

# one unit: synthesis with its reference, layout, two equivalence checks, report.
# The flow runs in a make of its own because its stages break under a shared
# job server.
$(IMPL_DIR)/unit/%/result.txt: FORCE
	@rm -rf $(IMPL_DIR)/unit/$* && mkdir -p $(IMPL_DIR)/unit/$*
	-SYNTH_THREADS=$(IMPL_CORES) SYNTH_REFERENCE=1 SYNTH_PROVABLE=$(call PROVABLE_OF,$*) \
	  SYNTH_PARAMETERS='$(UNIT_PARAMETERS.$*)' SYNTH_SDC=$(call UNIT_SDC_OF,$*) \
	  gatesyn tools/synth.tcl $(call UNIT_MODULE,$*) $(call UNIT_FILES_OF,$*) \
	  $(IMPL_DIR)/unit/$*/synth > $(IMPL_DIR)/unit/$*/synth.log 2>&1
	-module=$(call UNIT_MODULE,$*); results=$(abspath $(IMPL_DIR))/unit/$*/layout/results/asap7/$$module/base; \
	mkdir -p $$results && \
	cp $(IMPL_DIR)/unit/$*/synth/$$module.v $$results/1_2_yosys.v && cp $(call UNIT_SDC_OF,$*) $$results/1_2_yosys.sdc && \
	cd $(IMPL_DIR)/unit/$*/layout && \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(IMPL_ROOT)/syn/config.mk BCP_ROOT=$(IMPL_ROOT) \
	  UNIT=$$module UNIT_NETLIST=$$results/1_2_yosys.v WORK_HOME=$$PWD NUM_CORES=$(IMPL_CORES) \
	  OPENROAD_EXE=$$(command -v laypnr) -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish > flow.log 2>&1
	-EQUIV_RESET=$(call EQUIV_RESET_OF,$*) tools/impl_equiv.sh $(call UNIT_MODULE,$*) \
	  $(IMPL_DIR)/unit/$*/synth/$(call UNIT_MODULE,$*).v $(IMPL_DIR)/unit/$*/eq_synth $(ASAP7_LIBS)
	-EQUIV_RESET=$(call EQUIV_RESET_OF,$*) tools/impl_equiv.sh $(call UNIT_MODULE,$*) \
	  $(IMPL_DIR)/unit/$*/layout/results/asap7/$(call UNIT_MODULE,$*)/base/6_final.v \
	  $(IMPL_DIR)/unit/$*/eq_route $(ASAP7_LIBS)
	python3 tools/impl_report.py unit $(IMPL_DIR)/unit/$* $(call UNIT_MODULE,$*) > $@.tmp; mv $@.tmp $@

$(IMPL_DIR)/equiv/%/result.txt: FORCE
	@rm -rf $(IMPL_DIR)/equiv/$* && mkdir -p $(IMPL_DIR)/equiv/$*
	-SYNTH_THREADS=$(IMPL_CORES) SYNTH_REFERENCE=1 SYNTH_PROVABLE=$(call PROVABLE_OF,$*) gatesyn tools/synth.tcl $* $(RTL_F) \
	  $(IMPL_DIR)/equiv/$*/synth > $(IMPL_DIR)/equiv/$*/synth.log 2>&1
	-EQUIV_RESET=$(call EQUIV_RESET_OF,$*) tools/impl_equiv.sh $* $(IMPL_DIR)/equiv/$*/synth/$*.v $(IMPL_DIR)/equiv/$*/eq_synth $(ASAP7_LIBS)
	@if [ "$$(cat $(IMPL_DIR)/equiv/$*/eq_synth/exit_code 2>/dev/null)" = 0 ]; \
	then echo "PASS $* synthesized netlist equivalent, no layout" > $@; \
	else echo "FAIL $* synthesized netlist equivalence (exit $$(cat $(IMPL_DIR)/equiv/$*/eq_synth/exit_code 2>/dev/null || echo none)), no layout" > $@; fi

# netlist of make synth in the simulator: reset from unknown state, and one top-level test
GATE_NETLIST  = $(IMPL_DIR)/synth/$(TOP)/$(TOP).v
GATE_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)
GATE_TOP_TEST ?= rt_one_crossing

.PHONY: impl-gate

impl-gate: $(IMPL_DIR)/gate/reset.txt $(IMPL_DIR)/gate/top.txt $(IMPL_DIR)/gate/pulse.txt
	@cat $^

$(IMPL_DIR)/gate/files.f: FORCE
	@mkdir -p $(IMPL_DIR)/gate
	@printf '%s\n' +incdir+rtl +incdir+dv/top $(GATE_NETLIST) $(GATE_CELLS) syn/bcp_macros_model.v > $@

$(IMPL_DIR)/gate/reset.txt: $(IMPL_DIR)/gate/files.f FORCE
	-poppy sim -f $< syn/bcp_gate_reset_tb.sv --top bcp_gate_reset_tb --seed 1 -nospecify \
	  --timescale 1ns/1ps > $(IMPL_DIR)/gate/reset.log 2>&1; echo $$? > $(IMPL_DIR)/gate/reset.rc
	@if [ -f $(GATE_NETLIST) ] && [ "$$(cat $(IMPL_DIR)/gate/reset.rc)" = 0 ] && grep -q '^TEST PASSED' $(IMPL_DIR)/gate/reset.log; \
	then echo "PASS gate reset from unknown state" > $@; \
	else echo "FAIL gate reset from unknown state (exit $$(cat $(IMPL_DIR)/gate/reset.rc), see $(IMPL_DIR)/gate/reset.log)" > $@; fi

$(IMPL_DIR)/gate/top.txt: $(IMPL_DIR)/gate/files.f FORCE
	-poppy sim -f $< dv/top/bcp_tb_if.sv dv/top/bcp_tb_pkg.sv dv/top/checkers.sv dv/top/tb.sv --top tb \
	  --seed 1 -nospecify --timescale 1ns/1ps +seed=1 +test=$(GATE_TOP_TEST) \
	  > $(IMPL_DIR)/gate/top.log 2>&1; echo $$? > $(IMPL_DIR)/gate/top.rc
	@if [ -f $(GATE_NETLIST) ] && [ "$$(cat $(IMPL_DIR)/gate/top.rc)" = 0 ] && grep -q '^TEST PASSED' $(IMPL_DIR)/gate/top.log; \
	then echo "PASS gate top test $(GATE_TOP_TEST)" > $@; \
	else echo "FAIL gate top test $(GATE_TOP_TEST) (exit $$(cat $(IMPL_DIR)/gate/top.rc), see $(IMPL_DIR)/gate/top.log)" > $@; fi

# pulse processor netlist of make synth: reset from unknown state, then sample words in and frames out
PULSE_GATE_NETLIST = $(IMPL_DIR)/synth/$(PULSE_TOP)/$(PULSE_TOP).v

$(IMPL_DIR)/gate/pulse.f: FORCE
	@mkdir -p $(IMPL_DIR)/gate
	@printf '%s\n' +incdir+rtl $(PULSE_GATE_NETLIST) $(GATE_CELLS) syn/bcp_macros_model.v > $@

$(IMPL_DIR)/gate/pulse.txt: $(IMPL_DIR)/gate/pulse.f FORCE
	-poppy sim -f $< dv/gate/bcp_pulse_gate_tb.sv --top bcp_pulse_gate_tb --seed 1 -nospecify \
	  --timescale 1ns/1ps > $(IMPL_DIR)/gate/pulse.log 2>&1; echo $$? > $(IMPL_DIR)/gate/pulse.rc
	@if [ -f $(PULSE_GATE_NETLIST) ] && [ "$$(cat $(IMPL_DIR)/gate/pulse.rc)" = 0 ] && grep -q '^TEST PASSED' $(IMPL_DIR)/gate/pulse.log; \
	then echo "PASS gate pulse processor frames ($$(grep '^summary' $(IMPL_DIR)/gate/pulse.log))" > $@; \
	else echo "FAIL gate pulse processor frames (exit $$(cat $(IMPL_DIR)/gate/pulse.rc), see $(IMPL_DIR)/gate/pulse.log)" > $@; fi

# synthesis, layout and equivalence of the units (make synth, make pnr)

IMPL_DIR   := $(or $(BUILD_DIR),build)/impl
IMPL_ROOT  := $(CURDIR)
IMPL_CORES ?= 4
IMPL_UNITS := bcp_control bcp_link_rx bcp_link_align bcp_tower_map bcp_sum_engine \
              bcp_decision bcp_object_sel bcp_out_format bcp_readout_pipe bcp_derand

# units over 40,000 cells in make synth are not laid out whole
PNR_UNITS  ?= bcp_link_rx bcp_control bcp_out_format bcp_sum_engine bcp_object_sel bcp_link_align

ASAP7_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
              INVBUF_RVT_SS_nldm_220122.lib.gz AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
              SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib) \
              $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/, \
              fakeram7_256x256.lib fakeram7_64x256.lib fakeram_256x64.lib fakeregfile_128x64.lib)

.PHONY: impl-synth impl-pnr

impl-synth:
	@mkdir -p $(IMPL_DIR)/synth
	SYNTH_THREADS=$(IMPL_CORES) gatesyn tools/synth.tcl $(TOP) $(RTL_F) $(IMPL_DIR)/synth/$(TOP) \
	  $(IMPL_UNITS) > $(IMPL_DIR)/synth/$(TOP).log 2>&1
	python3 tools/impl_report.py synth $(IMPL_DIR)/synth/$(TOP)

impl-pnr: $(foreach u,$(PNR_UNITS),$(IMPL_DIR)/unit/$(u)/result.txt)
	@cat $^; passed=$$(grep -c '^PASS' $^ | awk -F: '{s+=$$NF} END {print s}'); \
	echo "pnr: $$passed passed, $$(( $(words $^) - passed )) failed"; \
	[ $$passed -eq $(words $^) ]

# one unit: synthesis with its reference, layout, two equivalence checks, report.
# The flow runs in a make of its own because its stages break under a shared
# job server.
$(IMPL_DIR)/unit/%/result.txt: FORCE
	@rm -rf $(IMPL_DIR)/unit/$* && mkdir -p $(IMPL_DIR)/unit/$*
	-SYNTH_THREADS=$(IMPL_CORES) SYNTH_REFERENCE=1 gatesyn tools/synth.tcl $* $(RTL_F) \
	  $(IMPL_DIR)/unit/$*/synth > $(IMPL_DIR)/unit/$*/synth.log 2>&1
	-results=$(abspath $(IMPL_DIR))/unit/$*/layout/results/asap7/$*/base; mkdir -p $$results && \
	cp $(IMPL_DIR)/unit/$*/synth/$*.v $$results/1_2_yosys.v && cp syn/bcp.sdc $$results/1_2_yosys.sdc && \
	cd $(IMPL_DIR)/unit/$*/layout && \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(IMPL_ROOT)/syn/config.mk BCP_ROOT=$(IMPL_ROOT) \
	  UNIT=$* UNIT_NETLIST=$$results/1_2_yosys.v WORK_HOME=$$PWD NUM_CORES=$(IMPL_CORES) \
	  OPENROAD_EXE=$$(command -v laypnr) -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish > flow.log 2>&1
	-tools/impl_equiv.sh $* $(IMPL_DIR)/unit/$*/synth/$*.v $(IMPL_DIR)/unit/$*/eq_synth $(ASAP7_LIBS)
	-tools/impl_equiv.sh $* $(IMPL_DIR)/unit/$*/layout/results/asap7/$*/base/6_final.v \
	  $(IMPL_DIR)/unit/$*/eq_route $(ASAP7_LIBS)
	python3 tools/impl_report.py unit $(IMPL_DIR)/unit/$* > $@.tmp; mv $@.tmp $@

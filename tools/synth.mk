# Synthesis at the ASAP7 slow corner, included by the Makefile

SYNTH_UNITS ?= regs qctx arb cmd be dptr dma cpl
SYNTH_TOPS ?= $(addprefix tnv_,$(SYNTH_UNITS)) tnv_client_top
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_THREADS ?= 4
SYNTH_SDC ?= syn/constraints.sdc
SYNTH_RESET ?= rst_n

# Slow-corner RVT cells, with the platform's barred cells
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR ?= $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_LIBS ?= \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Liberty of the fakeram and fakeregfile macros that the RAM wrappers
# instantiate. Empty while the wrappers hold plain arrays.
SYNTH_MACRO_LIBS ?=

# Units are built in the client configuration, their default
synth_file_list = $(if $(findstring enterprise,$(1)),rtl/tnv_enterprise.f,rtl/tnv_client.f)

SYNTH_TARGETS := $(addprefix synth-,$(SYNTH_TOPS))

.PHONY: synth $(sort $(SYNTH_TARGETS) synth-tnv_enterprise_top)

synth: $(SYNTH_TARGETS)

$(sort $(SYNTH_TARGETS) synth-tnv_enterprise_top): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@command -v gatesyn > /dev/null || { echo "synth: gatesyn not found"; exit 1; }
	@for lib in $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS); do \
	  test -r $$lib || { echo "synth: Liberty file missing: $$lib"; exit 1; }; \
	done
	@mkdir -p $(SYNTH_DIR)/$*
	@rm -f $(SYNTH_DIR)/$*/summary.txt $(SYNTH_DIR)/$*/run.json
	@echo "synth: $*"
	@gatesyn --run-record $(SYNTH_DIR)/$*/run.json tools/synth.tcl \
	  top=$* \
	  flist=$(call synth_file_list,$*) \
	  sdc=$(SYNTH_SDC) \
	  out=$(SYNTH_DIR)/$* \
	  threads=$(SYNTH_THREADS) \
	  reset=$(SYNTH_RESET) \
	  $(addprefix lib=,$(SYNTH_LIBS)) \
	  $(addprefix macro_lib=,$(SYNTH_MACRO_LIBS)) \
	  $(foreach pattern,$(SYNTH_DONT_USE),'dont_use=$(pattern)') \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1 \
	|| { status=$$?; \
	     grep -E '^(ERROR|Warning: \[SDC|synth:)' $(SYNTH_DIR)/$*/synth.log | head -5; \
	     echo "synth: $* failed with status $$status, log in $(SYNTH_DIR)/$*/synth.log"; \
	     rm -f $(SYNTH_DIR)/$*/summary.txt; exit 1; }
	@test -s $(SYNTH_DIR)/$*/summary.txt \
	  || { echo "synth: $* left no summary"; exit 1; }
	@cat $(SYNTH_DIR)/$*/summary.txt

# Synthesis targets, included by the top Makefile or run as make -f tools/synth.mk

ifndef SYNTH
include tools/tools.mk
endif

SYNTH_BUILD ?= $(or $(BUILD),build)/synth
SYNTH_THREADS ?= 4
STA ?= sta
RTL_LIST ?= rtl/dsd.f

# ASAP7 standard cells (RVT) at the slow (SS) and fast (FF) corners
ASAP7_LIB ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
asap7_cells = $(addprefix $(ASAP7_LIB)/asap7sc7p5t_, \
  AO_RVT_$(1)_nldm_211120.lib.gz INVBUF_RVT_$(1)_nldm_220122.lib.gz \
  OA_RVT_$(1)_nldm_211120.lib.gz SEQ_RVT_$(1)_nldm_220123.lib \
  SIMPLE_RVT_$(1)_nldm_211120.lib.gz)
SYNTH_SLOW_LIBS ?= $(call asap7_cells,SS)
SYNTH_FAST_LIBS ?= $(call asap7_cells,FF)

# Every macro that the RAM wrappers can pick; these libraries have one corner only
SYNTH_MACRO_LIBS ?= $(addprefix $(ASAP7_LIB)/, \
  fakeregfile_32x46.lib fakeregfile_64x64.lib fakeregfile_128x64.lib \
  fakeram7_64x256.lib fakeram7_128x64.lib fakeram7_256x32.lib \
  fakeram7_256x256.lib fakeram7_2048x39.lib)

SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_DEFINES ?= DSD_ASAP7_MACROS
SYNTH_PARAMS ?=
# Registers whose paths among themselves setup_apart.txt leaves out
SYNTH_APART ?=

SYNTH_UNITS ?= dsd_regs dsd_job_proc dsd_input_buf dsd_qr dsd_rotate dsd_dispatch \
  dsd_engine dsd_llr dsd_classifier dsd_rob dsd_packer dsd_health

# A unit takes syn/<unit>.sdc if there is one, else the shared unit budget
unit_sdc = $(firstword $(wildcard syn/$(1).sdc) syn/dsd_unit.sdc)

# $(1) top, $(2) sources or .f lists, $(3) SDC, $(4) output folder
define synth_run
	@mkdir -p $(4)
	@echo "synth: $(1) -> $(4)"
	@SYNTH_LIBS="$(SYNTH_SLOW_LIBS)" SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_DEFINES="$(SYNTH_DEFINES)" \
	  SYNTH_PARAMS="$(SYNTH_PARAMS)" SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_STAGES="$(SYNTH_STAGES)" \
	  SYNTH_APART="$(SYNTH_APART)" \
	  $(SYNTH) tools/synth.tcl $(1) $(4) $(3) $(2) > $(4)/synth.log 2>&1 \
	  || { grep -E "ERROR|Error" $(4)/synth.log | head -20; exit 1; }
	@grep -E "\[FLOW-04[02]\]" $(4)/synth.log | sed 's/^Note: /estimate        /' >> $(4)/summary.txt || true
	@HOLD_TOP=$(1) HOLD_DIR=$(4) HOLD_SDC=$(3) HOLD_LIBS="$(SYNTH_FAST_LIBS) $(SYNTH_MACRO_LIBS)" \
	  $(STA) -no_init -no_splash -exit syn/hold.tcl > $(4)/hold.log 2>&1 \
	  && grep -q "^hold slack" $(4)/summary.txt || { grep -E "^Error" $(4)/hold.log | head -20; exit 1; }
	@cat $(4)/summary.txt
endef

.PHONY: synth synth-unit synth-units

# FILES defaults to the whole design's list, of which only the unit is built
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit needs UNIT=<module>"; exit 1; }
	$(call synth_run,$(UNIT),$(or $(FILES),$(RTL_LIST)),$(call unit_sdc,$(UNIT)),$(SYNTH_BUILD)/$(UNIT))

synth-units:
	@status=0; for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory -f tools/synth.mk synth-unit UNIT=$$unit || status=1; \
	done; exit $$status

# The whole design's paths outside the engines go to setup_apart.txt
synth: SYNTH_APART = g_engine*
synth:
	$(call synth_run,dsd_top,$(RTL_LIST),syn/dsd_top.sdc,$(SYNTH_BUILD)/dsd_top)

# Layout of each unit under OpenROAD-flow-scripts with laypnr, and eqcheck of
# the routed netlists, included by the top Makefile after synth.mk

PNR_BUILD ?= $(or $(BUILD),build)/pnr
PNR_CONFIG ?= syn/pnr/config.mk
PNR_REPORT ?= syn/pnr/pnr_report.py
PNR_CORES ?= 4
EQ_BUDGET_S ?= 3600

# Units laid out whole, and the engine's parts (the engine alone is past the
# cell limit of a whole layout)
PNR_UNITS ?= dsd_regs dsd_job_proc dsd_input_buf dsd_qr dsd_rotate dsd_dispatch \
  dsd_llr dsd_classifier dsd_rob dsd_packer dsd_health
PNR_ENGINE_PARTS ?= dsd_node_metric dsd_s1_engine dsd_s2_engine dsd_node_entry
UNITS ?= $(PNR_UNITS) $(PNR_ENGINE_PARTS)

# Per-unit settings, if any, as NAME=value words for the flow
PNR_SETTINGS ?=

pnr_dir = $(PNR_BUILD)/$(1)
pnr_results = $(PNR_BUILD)/$(1)/flow/results/asap7/$(1)/base

.PHONY: pnr pnr-eq pnr-unit pnr-synth pnr-layout pnr-eq-unit pnr-report

# Every unit in turn, each to the end, then the report. A unit that fails is
# left for the report, which then fails.
pnr:
	@for unit in $(UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || echo "pnr: $$unit stopped"; \
	done
	@$(MAKE) --no-print-directory pnr-report UNITS="$(UNITS)"

pnr-eq:
	@for unit in $(UNITS); do \
	  $(MAKE) --no-print-directory pnr-eq-unit UNIT=$$unit || echo "pnr-eq: $$unit stopped"; \
	done
	@$(MAKE) --no-print-directory pnr-report UNITS="$(UNITS)"

pnr-report:
	python3 $(PNR_REPORT) --build $(PNR_BUILD) $(UNITS)

pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit needs UNIT=<module>"; exit 1; }
	@rm -rf $(call pnr_dir,$(UNIT))
	@mkdir -p $(call pnr_dir,$(UNIT))
	@$(MAKE) --no-print-directory pnr-synth UNIT=$(UNIT)
	@$(MAKE) --no-print-directory pnr-layout UNIT=$(UNIT)
	@$(MAKE) --no-print-directory pnr-eq-unit UNIT=$(UNIT)

# Synthesis with the inner stages that guide the equivalence check
pnr-synth: SYNTH_STAGES = $(call pnr_dir,$(UNIT))/synth/stages
pnr-synth:
	$(call synth_run,$(UNIT),$(RTL_LIST),$(call unit_sdc,$(UNIT)),$(call pnr_dir,$(UNIT))/synth)

# The stock flow on the synthesized netlist; its own targets redo every stage
pnr-layout:
	@rm -rf $(call pnr_dir,$(UNIT))/flow
	@mkdir -p $(call pnr_dir,$(UNIT))/flow
	@echo "layout: $(UNIT) -> $(call pnr_dir,$(UNIT))/flow"
	@start=$$(date +%s); \
	cd $(call pnr_dir,$(UNIT))/flow && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(UNIT) \
	  SYNTH_NETLIST_FILES=$(abspath $(call pnr_dir,$(UNIT))/synth/$(UNIT).v) \
	  OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES) $(PNR_SETTINGS) $(PNR_SETTINGS_$(UNIT)) \
	  > layout.log 2>&1; \
	status=$$?; echo "layout $$(( $$(date +%s) - start )) s exit $$status" > ../layout.status; \
	cat ../layout.status; exit $$status

# eqcheck refuses inputs in its working folder and paths through links, so the
# reference, netlist and stages are copied one folder below the job.
pnr-eq-unit:
	@test -n "$(UNIT)" || { echo "pnr-eq-unit needs UNIT=<module>"; exit 1; }
	@rm -rf $(call pnr_dir,$(UNIT))/eq
	@mkdir -p $(call pnr_dir,$(UNIT))/eq/in
	@test -f $(call pnr_results,$(UNIT))/6_final.v || \
	  { echo "equivalence not run, no routed netlist" > $(call pnr_dir,$(UNIT))/eq/status; \
	    cat $(call pnr_dir,$(UNIT))/eq/status; exit 1; }
	@cp $(call pnr_results,$(UNIT))/6_final.v $(call pnr_dir,$(UNIT))/eq/in/net.v
	@cp -r $(call pnr_dir,$(UNIT))/synth/stages $(call pnr_dir,$(UNIT))/eq/in/stages
	@$(SYNTH) ref --top $(UNIT) $(addprefix --lib ,$(SYNTH_SLOW_LIBS) $(SYNTH_MACRO_LIBS)) \
	  $(addprefix -D ,$(SYNTH_DEFINES)) --findings $(call pnr_dir,$(UNIT))/eq/in/ref.found \
	  -o $(call pnr_dir,$(UNIT))/eq/in/ref.v -f $(RTL_LIST) > $(call pnr_dir,$(UNIT))/eq/ref.log 2>&1 \
	  || { echo "equivalence not run, no reference" > $(call pnr_dir,$(UNIT))/eq/status; \
	       cat $(call pnr_dir,$(UNIT))/eq/status; exit 1; }
	@UNIT=$(UNIT) LIBS="$(SYNTH_SLOW_LIBS) $(SYNTH_MACRO_LIBS)" BUDGET=$(EQ_BUDGET_S) \
	  sh tools/eq_job.sh $(call pnr_dir,$(UNIT))/eq
	@start=$$(date +%s); \
	cd $(call pnr_dir,$(UNIT))/eq && $(EQCHECK) --config job.yaml > eq.log 2>&1; \
	status=$$?; \
	case $$status in 0) verdict=equivalent;; 1) verdict="not equivalent";; 2) verdict=undecided;; *) verdict="not run";; esac; \
	echo "equivalence $$verdict exit $$status $$(( $$(date +%s) - start )) s" > status; \
	cat status; exit $$status

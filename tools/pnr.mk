# Layout of each unit under OpenROAD-flow-scripts with laypnr, and eqcheck of
# the routed netlists, included by the top Makefile after synth.mk

PNR_BUILD ?= $(or $(BUILD),build)/pnr
PNR_CONFIG ?= syn/pnr/config.mk
PNR_REPORT ?= syn/pnr/pnr_report.py
PNR_CORES ?= 4
PNR_CELL_LIMIT ?= 40000
EQ_BUDGET_S ?= 3600

# Units laid out whole, and the QR unit, which is past the 40,000-cell limit
# of a whole layout, by its frames and the parts beside them (the Gram
# frame's sums, and the filter row that serves every update frame). dsd_rotate
# and dsd_engine are past the limit too and are not in UNITS: dsd_rotate has
# neither parts nor a size parameter, and the engine's parts are combinational
# and pass whole context records (near 14,000 ports for dsd_node_metric, 44,687
# for dsd_s1_engine), so a layout of one alone is sized by its ports and times
# nothing of the engine's cycle. Both are laid out whole, one at a time, with
# the limit lifted on the command line:
#   make pnr-unit UNIT=dsd_engine PNR_CELL_LIMIT=150000
#   make pnr-unit UNIT=dsd_rotate PNR_CELL_LIMIT=120000
PNR_UNITS ?= dsd_regs dsd_job_proc dsd_input_buf dsd_dispatch dsd_llr \
  dsd_classifier dsd_rob dsd_packer dsd_health
PNR_QR_PARTS ?= dsd_qr_scale dsd_qr_gram dsd_qr_gram_sum dsd_qr_filter \
  $(foreach level,0 1 2 3,dsd_qr_solve@LEVEL=$(level) dsd_qr_update@LEVEL=$(level))
UNITS ?= $(PNR_UNITS) $(PNR_QR_PARTS)

# Further settings for the flow, as NAME=value words
PNR_SETTINGS ?=

# A unit is a module, or module@NAME=value for a part that takes a parameter
# (dsd_qr_solve@LEVEL=2 is built in build/pnr/dsd_qr_solve_LEVEL2)
unit_module = $(firstword $(subst @, ,$(1)))
unit_params = $(wordlist 2,$(words $(subst @, ,$(1))),$(subst @, ,$(1)))
unit_folder = $(subst =,,$(subst @,_,$(1)))
pnr_dir = $(PNR_BUILD)/$(call unit_folder,$(1))
pnr_results = $(call pnr_dir,$(1))/flow/results/asap7/$(call unit_module,$(1))/base
MODULE = $(call unit_module,$(UNIT))

.PHONY: pnr pnr-eq pnr-unit pnr-synth pnr-ports pnr-layout pnr-eq-unit pnr-report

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
	@cells=$$(awk '$$1 == "cells" {print $$2}' $(call pnr_dir,$(UNIT))/synth/summary.txt); \
	test "$$cells" -le $(PNR_CELL_LIMIT) || \
	  { echo "layout $(UNIT): $$cells cells, past the limit of $(PNR_CELL_LIMIT) (PNR_CELL_LIMIT=N lifts it)"; exit 1; }
	@$(MAKE) --no-print-directory pnr-layout UNIT=$(UNIT)
	@$(MAKE) --no-print-directory pnr-eq-unit UNIT=$(UNIT)

# Synthesis with the inner stages that guide the equivalence check
pnr-synth: SYNTH_STAGES = $(call pnr_dir,$(UNIT))/synth/stages
pnr-synth: SYNTH_PARAMS = $(call unit_params,$(UNIT))
pnr-synth:
	$(call synth_run,$(MODULE),$(RTL_LIST),$(call unit_sdc,$(MODULE)),$(call pnr_dir,$(UNIT))/synth)

# Worst delays at each port of the synthesized netlist, at both corners with
# no external delay, which the port budgets of syn/pnr/budgets.tcl are set from
pnr-ports:
	@test -n "$(UNIT)" || { echo "pnr-ports needs UNIT=<module>"; exit 1; }
	@test -f $(call pnr_dir,$(UNIT))/synth/$(MODULE).v || \
	  { echo "pnr-ports: no netlist, run make pnr-synth UNIT=$(UNIT)"; exit 1; }
	@PORT_TOP=$(MODULE) PORT_NETLIST=$(call pnr_dir,$(UNIT))/synth/$(MODULE).v \
	  PORT_SLOW_LIBS="$(SYNTH_SLOW_LIBS) $(SYNTH_MACRO_LIBS)" \
	  PORT_FAST_LIBS="$(SYNTH_FAST_LIBS) $(SYNTH_MACRO_LIBS)" \
	  $(STA) -no_init -no_splash -exit syn/pnr/port_paths.tcl > $(call pnr_dir,$(UNIT))/synth/ports.log 2>&1; \
	grep -v '^Warning' $(call pnr_dir,$(UNIT))/synth/ports.log > $(call pnr_dir,$(UNIT))/synth/ports.txt; \
	grep -q '^# through' $(call pnr_dir,$(UNIT))/synth/ports.txt || \
	  { grep -E '^Error' $(call pnr_dir,$(UNIT))/synth/ports.log | head -5; echo "pnr-ports: no figures"; exit 1; }
	@cat $(call pnr_dir,$(UNIT))/synth/ports.txt

# The stock flow on the synthesized netlist; its own targets redo every stage
pnr-layout:
	@rm -rf $(call pnr_dir,$(UNIT))/flow
	@mkdir -p $(call pnr_dir,$(UNIT))/flow
	@echo "layout: $(UNIT) -> $(call pnr_dir,$(UNIT))/flow"
	@start=$$(date +%s); \
	cd $(call pnr_dir,$(UNIT))/flow && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(MODULE) \
	  SYNTH_NETLIST_FILES=$(abspath $(call pnr_dir,$(UNIT))/synth/$(MODULE).v) \
	  OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES) $(PNR_SETTINGS) \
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
	@$(SYNTH) ref --top $(MODULE) $(addprefix --lib ,$(SYNTH_SLOW_LIBS) $(SYNTH_MACRO_LIBS)) \
	  $(addprefix -D ,$(SYNTH_DEFINES)) $(addprefix -G ,$(call unit_params,$(UNIT))) --findings $(call pnr_dir,$(UNIT))/eq/in/ref.found \
	  -o $(call pnr_dir,$(UNIT))/eq/in/ref.v -f $(RTL_LIST) > $(call pnr_dir,$(UNIT))/eq/ref.log 2>&1 \
	  || { echo "equivalence not run, no reference" > $(call pnr_dir,$(UNIT))/eq/status; \
	       cat $(call pnr_dir,$(UNIT))/eq/status; exit 1; }
	@UNIT=$(MODULE) LIBS="$(SYNTH_SLOW_LIBS) $(SYNTH_MACRO_LIBS)" BUDGET=$(EQ_BUDGET_S) \
	  sh tools/eq_job.sh $(call pnr_dir,$(UNIT))/eq
	@start=$$(date +%s); \
	cd $(call pnr_dir,$(UNIT))/eq && $(EQCHECK) --config job.yaml > eq.log 2>&1; \
	status=$$?; \
	case $$status in 0) verdict=equivalent;; 1) verdict="not equivalent";; 2) verdict=undecided;; *) verdict="not run";; esac; \
	echo "equivalence $$verdict exit $$status $$(( $$(date +%s) - start )) s" > status; \
	cat status; exit $$status

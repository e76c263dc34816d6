# Doune-SD build and test entry points. Tool commands live in tools/tools.mk.

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk

BUILD ?= build
JOBS ?= $(shell nproc)
TOP = dsd_top
RTL_LIST = rtl/dsd.f
MACRO_MODELS = dv/models/macros.f

# Unit tests: name:filelist:top:simulator options. Every unit test starts its
# unit from a random initial state.
RANDOM_INIT = --two-state=random:1,--two-state-module
UNIT_TESTS = \
  fifo:dv/unit/fifo/files.f:tb_fifo:$(RANDOM_INIT),dsd_fifo \
  ram:dv/unit/ram/files.f:tb_ram \
  ram_macros:dv/unit/ram/files_macros.f:tb_ram \
  rob:dv/unit/rob/files.f:tb_rob:$(RANDOM_INIT),dsd_rob \
  packer:dv/unit/packer/files.f:tb_packer:$(RANDOM_INIT),dsd_packer \
  job_proc:dv/unit/job_proc/files.f:tb_job_proc:$(RANDOM_INIT),dsd_job_proc \
  input_buf:dv/unit/input_buf/files.f:tb_input_buf:$(RANDOM_INIT),dsd_input_buf \
  input_apri:dv/unit/input_apri/files.f:tb_input_apri:$(RANDOM_INIT),dsd_input_apri_path \
  rotate:dv/unit/rotate/files.f:tb_rotate:$(RANDOM_INIT),dsd_rotate \
  qr:dv/unit/qr/files.f:tb_qr:$(RANDOM_INIT),dsd_qr \
  engine:dv/unit/engine/files.f:tb_engine:$(RANDOM_INIT),dsd_engine \
  dispatch:dv/unit/dispatch/files.f:tb_dispatch:$(RANDOM_INIT),dsd_dispatch \
  dispatch_macros:dv/unit/dispatch/files_macros.f:tb_dispatch:$(RANDOM_INIT),dsd_dispatch \
  llr:dv/unit/llr/files.f:tb_llr:$(RANDOM_INIT),dsd_llr \
  health:dv/unit/health/files.f:tb_health:$(RANDOM_INIT),dsd_health \
  classifier:dv/unit/classifier/files.f:tb_classifier:$(RANDOM_INIT),dsd_classifier \
  model:dv/model/test/files.f:tb_dsd_model

# Top-level tests: name:filelist:top:options
TOP_LIST = dv/top/files.f:tb_top
TOP_QUICK = smoke plain_random back_to_back random_caps t1_eq_nt zero_column sigma0_sat lost_tlast extra_tlast lost_packet short_long interference tiny_column sigma_spread abort_mid abort_full abort_closed abort_empty abort_poll registers field_error bus_error bus_error_poll input_timeout sink_stall reset_traffic \
  counters counters_sat lead_ahead lead_bound lead_past lead_abort_stale lead_timeout_stale \
  reg_meet ring_change fuzz_quick stale_age stale_left seq_next write_error_held \
  lost_lead_full lost_run timeout_tail \
  intf_basic intf_tie intf_256_qpsk intf_strong intf_zero_tiny intf_two_sets intf_window \
  intf_rerun_cap intf_abort_full intf_reset intf_fields $(APRI_TESTS) $(NR8_TESTS)
# Extra options of single tests; counters_sat builds the block with 6-bit counters
TOP_OPTIONS_counters_sat = ,-GHEALTH_COUNT_W=6
TOP_TESTS = $(foreach t,$(TOP_QUICK),top_$(t):$(TOP_LIST):+test=$(t)$(TOP_OPTIONS_$(t))) \
  top_rand_init:$(TOP_LIST):+test=rand_init,$(RANDOM_INIT),dsd_top

# Target tests read case folders that the stimulus generator writes
CASES = $(BUILD)/cases
TARGET_TESTS = \
  target_slot:$(TOP_LIST):+test=slot,+case=$(CASES)/slot \
  target_slot_cap:$(TOP_LIST):+test=slot_cap,+case=$(CASES)/slot_cap \
  target_ber:$(TOP_LIST):+test=ber,+case=$(CASES)/ber \
  target_ber_t40:$(TOP_LIST):+test=ber,+case=$(CASES)/ber_t40 \
  target_classifier:$(TOP_LIST):+test=classifier,+case=$(CASES)/classifier \
  target_intf_symbol:$(TOP_LIST):+test=intf_symbol,+case=$(CASES)/intf_symbol \
  target_slot_apri:$(TOP_LIST):+test=slot_apri,+case=$(CASES)/slot \
  target_slot_nr8:$(TOP_LIST):+test=slot,+case=$(CASES)/slot_nr8 \
  target_ber_nr8:$(TOP_LIST):+test=ber,+case=$(CASES)/ber_nr8 \
  target_classifier_nr8:$(TOP_LIST):+test=classifier_nr8,+case=$(CASES)/classifier_nr8

APRI_TESTS = apri_basic apri_zero apri_plain_mix apri_field_error apri_stray apri_stale_age \
  apri_short_long apri_lost_packet apri_timeout apri_lead apri_abort apri_status_error apri_reset \
  apri_clamp apri_intf apri_meet apri_counters

# Eight receive antennas, each case of review rows R8-1 to R8-5
NR8_TESTS = nr8_plain nr8_ring_mix nr8_mismatch nr8_cut_start nr8_cut_tlast nr8_cut_timeout \
  nr8_cut_abort nr8_cut_reset nr8_intf nr8_apri nr8_zero_column nr8_sat_upper nr8_sigma0 \
  nr8_strong nr8_invalid_drain

# The 14-symbol, 273-PRB job at NR = 8 runs for minutes, so it stays out of coverage
LONG_TESTS = top_nr8_long:$(TOP_LIST):+test=nr8_long

# Tests that fail today and are listed as known issues in the README
KNOWN_ISSUES =

.PHONY: all lint elab test model-selftest cases coverage coverage-run mutants formal synth-engine fuzz gls \
  apri-measure apri-ber clean

all: lint elab test

lint:
	verilator --lint-only -Wall --top-module $(TOP) rtl/dsd_lint.vlt -f $(RTL_LIST)
	verilator --lint-only -Wall --top-module $(TOP) rtl/dsd_lint.vlt +define+DSD_ASAP7_MACROS -f $(MACRO_MODELS) -f $(RTL_LIST)
	slang --top $(TOP) -f $(RTL_LIST) -Wextra -Werror
	# The RAM wrappers cast to the macro's width, which equals the array width for some sizes
	slang --top $(TOP) -DDSD_ASAP7_MACROS -f $(MACRO_MODELS) -f $(RTL_LIST) -Wextra -Wno-useless-cast -Werror
	@echo "lint: clean"

elab:
	$(ELAB_LINT) --top $(TOP) -f $(RTL_LIST)
	@echo "elab: clean"

# The model's own checks against the specification, independent of the RTL
model-selftest:
	bash dv/model/test/run_selftest.sh

test: model-selftest cases
	SIM_RUN="$(SIM_RUN)" dv/run_tests.sh $(BUILD)/test $(JOBS) "$(KNOWN_ISSUES)" -- \
	  $(UNIT_TESTS) $(TOP_TESTS) $(LONG_TESTS) $(TARGET_TESTS)

cases: $(CASES)/slot/.done $(CASES)/slot_cap/.done $(CASES)/ber/.done $(CASES)/ber_t40/.done \
  $(CASES)/classifier/.done $(CASES)/intf_symbol/.done \
  $(CASES)/slot_nr8/.done $(CASES)/ber_nr8/.done $(CASES)/classifier_nr8/.done

$(CASES)/%/.done: dv/gen/dsd_cases.py dv/tests/cases/ber_snr.txt
	python3 dv/gen/dsd_cases.py $* --out $(CASES)/$*
	touch $@

# Cases at eight receive antennas take the operating point of 8x4 16-QAM
NR8_CASES = $(CASES)/slot_nr8/.done $(CASES)/ber_nr8/.done
$(NR8_CASES): $(CASES)/%/.done: dv/gen/dsd_cases.py dv/tests/cases/ber_snr_nr8.txt
	python3 dv/gen/dsd_cases.py $* --out $(CASES)/$*
	touch $@

# One BLAS thread: the exhaustive search runs small products, which threads only slow down
INTF_CASES = $(CASES)/classifier/.done $(CASES)/intf_symbol/.done $(CASES)/classifier_nr8/.done
$(INTF_CASES): $(CASES)/%/.done: dv/gen/dsd_cases.py dv/gen/intf_cases.py dv/gen/classify_float.py
	OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 python3 dv/gen/dsd_cases.py $* --out $(CASES)/$*
	touch $@

# Line, branch and user coverage under Verilator: the unit tests and the
# top-level tests of make test, merged, with the test plan's cover points
# required. The target tests run in make test only, because each of them runs
# for minutes (doc/verification.rst, "Coverage").
COVERAGE = $(BUILD)/coverage
COVERAGE_TESTS = $(UNIT_TESTS) $(TOP_TESTS)
COVERAGE_PLAN = --plan doc/verification.rst
coverage-run:
	CCACHE_DIR=$(abspath $(BUILD))/ccache python3 dv/coverage/run_verilator.py --out $(COVERAGE) \
	  --jobs $(JOBS) --random-init="$(RANDOM_INIT)" --known "$(KNOWN_ISSUES)" $(COVERAGE_TESTS)

coverage:
	$(MAKE) coverage-run; status=$$?; \
	python3 dv/coverage/report.py --out $(COVERAGE) --exclusions dv/coverage/exclusions.txt \
	  $(COVERAGE_PLAN) || status=1; exit $$status

# The fuzz target: 2,000 jobs on seed 1, outside CI, with its RESULT line kept
fuzz:
	SIM_RUN="$(SIM_RUN)" TEST_TIMEOUT=3600 dv/run_tests.sh $(BUILD)/fuzz 1 "$(KNOWN_ISSUES)" -- \
	  top_fuzz:$(TOP_LIST):+test=fuzz,+fuzz_jobs=2000; \
	status=$$?; grep '^RESULT fuzz' $(BUILD)/fuzz/top_fuzz.log | tee $(BUILD)/fuzz/result.txt; exit $$status

# Extrinsic information of iterative detection on the model, each setting of its a-priori
# rules against floating-point exhaustive max-log MAP, outside CI (dv/model/README.rst)
APRI_CASE = $(BUILD)/model/apri_case
MODEL_SOURCES = $(filter-out %_dpi.cpp,$(wildcard dv/model/dsd_model_*.cpp))
$(APRI_CASE): dv/model/test/apri_case.cpp $(MODEL_SOURCES) dv/model/dsd_model.h
	@mkdir -p $(@D)
	g++ -std=c++17 -O2 -Wall -Wextra -Werror -o $@ dv/model/test/apri_case.cpp $(MODEL_SOURCES)

apri-measure: $(APRI_CASE)
	@mkdir -p $(BUILD)/apri
	OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 python3 dv/gen/apri_float.py --model $(APRI_CASE) \
	  --out $(BUILD)/apri > $(BUILD)/apri/result.txt; status=$$?; cat $(BUILD)/apri/result.txt; exit $$status

# A-posteriori sign BER and extrinsic information of the block on the BER test's REs with
# a-priori LLRs at I_A 0.2, 0.5 and 0.8, beside floating-point max-log MAP (outside CI)
APRI_BER = $(BUILD)/apri_ber
APRI_BER_TESTS = $(foreach p,20 50 80,top_apri_ber_$(p):$(TOP_LIST):+test=apri_ber,+case=$(APRI_BER)/apri_$(p))
apri-ber:
	python3 dv/gen/apri_ber.py cases --out $(APRI_BER)
	SIM_RUN="$(SIM_RUN)" TEST_TIMEOUT=7200 dv/run_tests.sh $(APRI_BER)/sim 3 "" -- $(APRI_BER_TESTS); \
	status=$$?; OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 python3 dv/gen/apri_ber.py report --out $(APRI_BER) \
	  > $(APRI_BER)/result.txt || status=1; cat $(APRI_BER)/result.txt; exit $$status

# Survivors without a waiver must be proved equivalent by their eqy job. A job
# that does not finish in time would be listed here as a known issue. Each row
# runs its unit test with the options of UNIT_TESTS, random initial state included.
MUTANT_KNOWN_ISSUES = M28
mutants:
	SIM_RUN="$(SIM_RUN)" MUTANT_KNOWN_ISSUES="$(MUTANT_KNOWN_ISSUES)" \
	  python3 dv/mutants/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) --unit-tests "$(UNIT_TESTS)"
	python3 dv/mutants/eqy/prove.py --jobs $(JOBS) --skip "$(MUTANT_KNOWN_ISSUES)"

# Proofs of the FIFO, the reorder buffer, the packer, the tag flow through the
# dispatcher and the classifier (dv/formal/README.rst)
formal:
	JOBS=$(JOBS) dv/formal/run_formal.sh

# One engine alone, for the four-cycle loop's timing
synth-engine:
	$(MAKE) synth-unit UNIT=dsd_engine

# Gate-level tests of the synthesized netlist, outside CI. The netlist of make
# synth starts from X on the ASAP7 cell models of OpenROAD-flow-scripts, without
# timing, and on the behavioural macro models.
GLS_NETLIST ?= $(BUILD)/synth/dsd_top/dsd_top.v
ASAP7_CELL_MODELS ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_OPTIONS = $(SIM_NETLIST_OPTIONS),-f,$(BUILD)/gls/cells.f,$(GLS_NETLIST)
GLS_TESTS = gls_reset_known:dv/top/gls.f:tb_top:+test=reset_known,$(GLS_OPTIONS) \
  gls_smoke:dv/top/gls.f:tb_top:+test=smoke,$(GLS_OPTIONS)

gls:
	@test -f $(GLS_NETLIST) || { echo "gls: no netlist at $(GLS_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(BUILD)/gls
	ls $(ASAP7_CELL_MODELS)/*RVT*.v $(ASAP7_CELL_MODELS)/empty.v > $(BUILD)/gls/cells.f
	@start=$$(date +%s); \
	SIM_RUN="$(SIM_RUN)" TEST_TIMEOUT=3600 dv/run_tests.sh $(BUILD)/gls 2 "" -- $(GLS_TESTS); \
	status=$$?; echo "gls: $$(( $$(date +%s) - start )) s"; exit $$status

clean:
	rm -rf $(BUILD)

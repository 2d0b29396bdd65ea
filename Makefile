# Rockford-DSP build and test

SHELL := /bin/bash
BUILD ?= $(CURDIR)/build
export BUILD
export TMPDIR ?= /tmp


# Parallel jobs follow the cores this run may use (nproc honours taskset),
# at most one per 2.5 GB of memory. The top-level build gets all but two of
# the cores for its compile.
CORES := $(shell nproc)
MEMORY_GB := $(shell awk '/MemTotal/ {print int($$2 / 1048576)}' /proc/meminfo)
JOBS ?= $(shell echo $$(( $(CORES) < $(MEMORY_GB) * 2 / 5 ? $(CORES) : $(MEMORY_GB) * 2 / 5 )))
VL_JOBS ?= 2
VL_TOP_JOBS ?= $(shell echo $$(( $(CORES) > 4 ? $(CORES) - 2 : $(CORES) )))
export JOBS VL_JOBS VL_TOP_JOBS

# One make of the test command (make lint test elab formal) runs lint, elaboration and the proofs
# one after the other beside the test queue, with their output in $(BUILD)/NAME.log, and coverage once the
# queue has ended when it is a goal too. Every step leaves $(BUILD)/step_NAME.txt, which the step after it
# waits for.
BESIDE := $(if $(filter test,$(MAKECMDGOALS)),$(filter lint elab formal,$(MAKECMDGOALS)))
ifneq ($(BESIDE),)
MAKEFLAGS += -j$(words $(MAKECMDGOALS))
CHECK_JOBS := $(shell echo $$(( $(CORES) > 4 ? 2 : 1 )))
CHECK_ENV := STEP_LOG=1 JOBS=$(CHECK_JOBS)
$(shell rm -f $(foreach goal,$(MAKECMDGOALS),$(BUILD)/step_$(goal).txt))
endif
STEP := bash scripts/step.sh
wait_for = $(if $(1),@while [ ! -e $(BUILD)/step_$(1).txt ]; do sleep 5; done)

.PHONY: all lint test test-queue elab elab-full formal model-test coverage full ber budget tracker-study offset-study upd-study hest-study eqlock-study tr-study synth pnr netlist mutants regs clean

all: lint test elab

# Generated headers
regs:
	python3 scripts/gen_regs.py
	python3 scripts/gen_frame.py

# Lint both shipped builds with Verilator and slang
lint:
	@$(CHECK_ENV) $(STEP) lint bash scripts/lint.sh

# Elaborate with Yosys and check for latches, loops and driver faults: the
# reduced build whole in CI, every unit at full width in make full
elab:
	$(call wait_for,$(filter lint,$(BESIDE)))
	@mkdir -p $(BUILD)/elab
	@$(CHECK_ENV) $(STEP) elab bash scripts/elab.sh $(BUILD)/elab reduced

elab-full:
	@mkdir -p $(BUILD)/elab_full
	@bash scripts/elab.sh $(BUILD)/elab_full full

# SymbiYosys proofs of dv/formal, one result line per property
formal:
	$(call wait_for,$(lastword $(filter lint elab,$(BESIDE))))
	@mkdir -p $(BUILD)
	@$(CHECK_ENV) $(STEP) formal bash scripts/formal.sh

# Self-checking tests: the model beside one queue of the unit and top-level
# tests of CI and the mutant rows, then the count of every mutant row. The
# tests of the queue are built with coverage when coverage is a goal of the
# same make (make test coverage) or COVERAGE=1 is set.
TEST_COVERAGE := $(if $(or $(filter coverage,$(MAKECMDGOALS)),$(COVERAGE)),1)
test:
	@$(STEP) test $(MAKE) --no-print-directory test-queue

test-queue:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/results.txt $(BUILD)/mutants/v*.json
	@$(MAKE) --no-print-directory model-test & COVERAGE=$(TEST_COVERAGE) bash scripts/run_list.sh ci mutants; wait
	@if python3 scripts/mutants.py report; then echo "PASS mutants" >> $(BUILD)/results.txt; \
	else echo "FAIL mutants" >> $(BUILD)/results.txt; fi
	@bash scripts/summary.sh $(BUILD)/results.txt dv/known_issues.txt

# Line, branch and cover point coverage of the last make test, or of any
# COVERAGE=1 runs in the results
coverage:
	$(call wait_for,$(if $(BESIDE),test))
	@mkdir -p $(BUILD)
	@set -o pipefail; $(STEP) coverage python3 scripts/coverage.py | tee $(BUILD)/coverage.log

model-test:
	@echo "== model tests"
	@if python3 -m pytest -q dv/model/tests > $(BUILD)/pytest.log 2>&1; then \
	  tail -1 $(BUILD)/pytest.log; echo "PASS model" >> $(BUILD)/results.txt; \
	else tail -30 $(BUILD)/pytest.log; echo "FAIL model" >> $(BUILD)/results.txt; fi

# Full-width builds of the large units, the full-width top run, the long
# top-level cases (up to 90 minutes each) and the full-width elaboration,
# outside CI
full:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/results.txt
	@SIM_TIMEOUT=$${SIM_TIMEOUT:-5400} bash scripts/run_list.sh full
	@if $(MAKE) --no-print-directory elab-full; then echo "PASS elab-full" >> $(BUILD)/results.txt; \
	else echo "FAIL elab-full" >> $(BUILD)/results.txt; fi
	@bash scripts/summary.sh $(BUILD)/results.txt dv/known_issues.txt

# BER points listed by ber.py, side by side on one top-level build, then the implementation loss and
# tracking penalty from them
ber:
	@mkdir -p $(BUILD)
	@BUILD_ONLY=1 bash scripts/run_test.sh dv/top 16 4
	@python3 dv/top/ber.py --list | xargs -P $(JOBS) -I CASE bash scripts/run_test.sh dv/top 16 4 CASE
	@set -o pipefail; python3 dv/top/ber.py --build $(BUILD) | tee $(BUILD)/ber_report.txt

# Loss budget of the floating-point model at BER 1e-2, and its departures from the bit-exact model on the
# BER cases that show them, outside CI
BUDGET_JOBS ?= 3
BUDGET_CASES := ber_16qam_static_b ber_qpsk_static_a ber_qpsk_a

budget:
	@mkdir -p $(BUILD)
	set -o pipefail; python3 dv/model/rk_budget.py --jobs $(BUDGET_JOBS) | tee $(BUILD)/budget.txt
	set -o pipefail; python3 dv/model/rk_budget.py --departures $(BUDGET_CASES) | tee $(BUILD)/budget_departures.txt

# Floating-point study of the blind error and the tracker loops on the top-level channels, outside CI
STUDY_QAM_CASES := ber_16qam_static_b ber_16qam_b acq_16qam_2 awgn_16qam
STUDY_CASES := $(STUDY_QAM_CASES) ber_qpsk_b ber_qpsk_static_b acq_qpsk_1 slip_16qam slip_qpsk
SECOND_CASES := ber_qpsk_b ber_qpsk_static_b ber_16qam_b ber_16qam_static_b slip_16qam slip_qpsk
STUDY := python3 dv/model/rk_tracker_study.py

tracker-study:
	$(STUDY) --gradient
	$(STUDY) --cases $(STUDY_CASES) --variants design --loop first
	$(STUDY) --cases $(STUDY_QAM_CASES) --variants cma ring --trk-shift 6
	$(STUDY) --cases ber_16qam_b --variants cma --trk-shift 5
	$(STUDY) --cases ber_16qam_b --variants cma --trk-shift 4
	$(STUDY) --cases ber_16qam_b --variants design --trk-shift 2 --loop first
	$(STUDY) --cases $(SECOND_CASES) --variants design
	$(STUDY) --cases ber_qpsk_b ber_16qam_b slip_16qam --variants design --loop rate_shift=8
	$(STUDY) --cases ber_qpsk_b ber_16qam_b --variants design --loop rate_shift=7
	$(STUDY) --cases slip_16qam --variants design --loop rate_shift=8 handover=1
	$(STUDY) --cases slip_16qam slip_qpsk --variants design --static --loop second
	$(STUDY) --cases slip_qpsk --variants design --static --loop second rate_input=gradient
	$(STUDY) --cases ber_qpsk_b ber_qpsk_static_b ber_16qam_b ber_16qam_static_b --variants design --firmware-table
	$(STUDY) --cases ber_16qam_b ber_16qam_static_b --variants design --firmware-table --seed 41
	$(STUDY) --cases ber_16qam_b ber_16qam_static_b --variants design --seed 41
	$(STUDY) --cases ber_16qam_b ber_qpsk_b --variants design --offset-table
	$(STUDY) --cases ber_16qam_b --variants design --offset-table --seed 41
	$(STUDY) --cases ber_16qam_static_b --variants design --offset-table

# Floating-point study of a CD swap to the matched filter at the measured carrier offset (doc/budget.rst),
# outside CI
OFFSET_STUDY := python3 dv/model/rk_offset_study.py

offset-study:
	$(OFFSET_STUDY) --cases ber_16qam_b ber_16qam_static_b ber_qpsk_b --reference
	$(OFFSET_STUDY) --cases ber_16qam_b ber_16qam_static_b --seed 41 --reference
	$(OFFSET_STUDY) --cases ber_16qam_b ber_16qam_static_b ber_qpsk_b --after-lock 256 --reference
	$(OFFSET_STUDY) --cases freq_edge_p --offsets 0 4 -4 --after-lock 64 --blocks 1536 --reference

# Floating-point study of the decision-directed and pilot update error (doc/upd.rst), outside CI
UPD_STUDY_CASES := ber_qpsk_static_b ber_qpsk_b ber_16qam_static_b ber_16qam_b resp_2g resp_4g

UPD_BER_CASES := ber_qpsk_static_b ber_qpsk_b ber_16qam_static_b ber_16qam_b

upd-study:
	python3 dv/model/rk_upd_study.py --cases $(UPD_STUDY_CASES) --errors blind decision locked
	python3 dv/model/rk_upd_study.py --cases ber_qpsk_b ber_16qam_b slip_16qam --errors power corrected
	python3 dv/model/rk_upd_study.py --cases slip_16qam --errors blind decision
	python3 dv/model/rk_upd_study.py --cases $(UPD_BER_CASES) --errors decision --effect-point 168
	python3 dv/model/rk_upd_study.py --cases ber_16qam_static_b ber_16qam_b --errors blind decision --seed 41
	python3 dv/model/rk_upd_study.py --cases ber_16qam_static_b ber_16qam_b --errors decision --effect-point 168 --seed 41

# Floating-point study of the training fit of the H path and of the tracker at its swap (doc/upd.rst), outside CI
HEST_SWAP_VARIANTS := identity preset_kept preset_held preset preset_exact preset_scaled preset_herm preset_slots \
  preset_back4 preset_back16 preset_built
HEST_TIMING_VARIANTS := identity preset identity_timing preset_timing preset_timing_sign preset_timing_natural
HEST_BUILT_VARIANTS := preset_built preset_timing built_frame built_timing built_both

hest-study:
	@mkdir -p $(BUILD)
	set -o pipefail; python3 dv/model/rk_hest_study.py --seeds 1 2 3 | tee $(BUILD)/hest_study.txt
	set -o pipefail; python3 dv/model/rk_hest_study.py --channels acq --seeds 1 2 3 --fits correlation ls9 --delay 0.27 | tee $(BUILD)/hest_study_delay.txt
	set -o pipefail; python3 dv/model/rk_hest_study.py --swap --seeds 1 2 3 --variants $(HEST_SWAP_VARIANTS) | tee $(BUILD)/hest_study_swap.txt
	set -o pipefail; python3 dv/model/rk_hest_study.py --swap --channels acq --seeds 1 2 3 --ep 150 --variants identity preset | tee $(BUILD)/hest_study_swap150.txt
	set -o pipefail; python3 dv/model/rk_hest_study.py --swap --channels acq --modes qpsk --offset 4e9 --seeds 1 2 3 --variants identity preset | tee $(BUILD)/hest_study_swap4g.txt
	set -o pipefail; python3 dv/model/rk_hest_study.py --swap --channels acq --seeds 1 2 3 --delay 0.27 --variants $(HEST_TIMING_VARIANTS) | tee $(BUILD)/hest_study_timing.txt
	set -o pipefail; python3 dv/model/rk_hest_study.py --swap --channels acq --seeds 1 2 3 --delay 0.27 --start identity --variants $(HEST_BUILT_VARIANTS) | tee $(BUILD)/hest_study_built_identity.txt
	set -o pipefail; python3 dv/model/rk_hest_study.py --swap --channels acq --seeds 1 2 3 --delay 0.27 --start crossed --variants $(HEST_BUILT_VARIANTS) | tee $(BUILD)/hest_study_built_crossed.txt
	set -o pipefail; python3 dv/model/rk_hest_study.py --swap --channels acq --seeds 1 2 3 --delay 0.27 --start phased --variants $(HEST_BUILT_VARIANTS) | tee $(BUILD)/hest_study_built_phased.txt

# Floating-point study of DP-16QAM equalizer lock from the output power (doc/ctl.rst), outside CI
EQLOCK_ACQ_CASES := acq_16qam_1 acq_16qam_2 acq_16qam_3 acq_16qam_4 acq_16qam_5 acq_16qam_6 \
  acq_16qam_p0_11 acq_16qam_p0_12 acq_16qam_p0_13 acq_16qam_p119_11 acq_16qam_p119_12 acq_16qam_p119_13

eqlock-study:
	python3 dv/model/rk_eqlock_study.py --esn0 13.9 11.9
	python3 dv/model/rk_eqlock_study.py --esn0 13.9 11.9 --seed 41
	python3 dv/model/rk_eqlock_study.py --case slip_16qam --esn0 13.9 --faults right --blocks 4608 \
	  --fault-block 100000 --windows
	python3 dv/model/rk_eqlock_study.py --case ber_16qam_a --esn0 13.4 --faults right --fault-block 100000 --windows
	python3 dv/model/rk_eqlock_study.py --acquisition $(EQLOCK_ACQ_CASES)

# Timing pull-in study on the top-level channels (doc/tr.rst), outside CI
TR_STUDY_JOBS ?= 2
TR_EXACT_CASES := tap_read freq_edge_m freq_in_m acq_qpsk_p3_11 freq_edge_p freq_in_p acq_qpsk_1 acq_16qam_1 awgn_qpsk awgn_16qam \
  tr_step_clean tr_step_fast acq_qpsk_worst acq_16qam_worst
TR_BER_CASES := $(foreach point,a b c d e,ber_qpsk_$(point) ber_qpsk_static_$(point) ber_16qam_$(point) ber_16qam_static_$(point))

tr-study:
	@mkdir -p $(BUILD)
	set -o pipefail; python3 dv/model/rk_tr_study.py --jobs $(TR_STUDY_JOBS) | tee $(BUILD)/tr_study.txt
	set -o pipefail; python3 dv/model/rk_tr_study.py --exact --variants no_step no_repeat main_rule design --cases $(TR_EXACT_CASES) \
	  --jobs $(TR_STUDY_JOBS) | tee $(BUILD)/tr_study_exact.txt
	set -o pipefail; python3 dv/model/rk_tr_study.py --variants no_repeat main_rule design --cases $(TR_BER_CASES) \
	  --jobs $(TR_STUDY_JOBS) | tee $(BUILD)/tr_study_ber.txt

# One unit or top-level test in both builds, for example make unit-fft
unit-%:
	@scripts/run_test.sh dv/unit/$* 16 4
	@scripts/run_test.sh dv/unit/$* 160 1

top-%:
	@scripts/run_test.sh dv/top 16 4 $*

# Unit synthesis and timing, and the layout of one unit, outside CI
synth:
	@bash syn/run.sh synth $(BUILD)/synth

pnr:
	@bash syn/run.sh pnr $(BUILD)/synth/pnr

# Reset of one netlist of make synth in Icarus, from unknown values
NETLIST_LINE ?= rk_upd_hest_comb_BLOCK_BEATS4
NETLIST_CONTROLS ?= done rd_index h_valid h_id
netlist:
	@bash syn/netlist.sh $(BUILD)/synth/$(NETLIST_LINE) "$(NETLIST_CONTROLS)"

# Deliberate test bugs on copies of the RTL, every row of the table
mutants:
	@if python3 scripts/mutants.py run; then echo "PASS mutants" >> $(BUILD)/results.txt; \
	else echo "FAIL mutants" >> $(BUILD)/results.txt; fi

clean:
	rm -rf $(BUILD)

# Rockford-DSP build and test

SHELL := /bin/bash
BUILD ?= $(CURDIR)/build
export BUILD
export TMPDIR ?= /tmp


# Test groups are listed in dv/tests.txt
JOBS ?= 4
export JOBS

.PHONY: all lint test elab model-test full ber synth pnr mutants regs clean

all: lint test elab

# Generated headers
regs:
	python3 scripts/gen_regs.py
	python3 scripts/gen_frame.py

# Lint both shipped builds with Verilator and slang
lint:
	@bash scripts/lint.sh

# Elaborate with Yosys and check for latches, loops and driver faults
elab:
	@mkdir -p $(BUILD)/elab
	@bash scripts/elab.sh $(BUILD)/elab

# Self-checking tests: the model, then the unit and top-level tests of CI
test:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/results.txt
	@$(MAKE) --no-print-directory model-test
	@bash scripts/run_list.sh ci
	@$(MAKE) --no-print-directory mutants
	@bash scripts/summary.sh $(BUILD)/results.txt dv/known_issues.txt

model-test:
	@echo "== model tests"
	@if python3 -m pytest -q dv/model/tests > $(BUILD)/pytest.log 2>&1; then \
	  tail -1 $(BUILD)/pytest.log; echo "PASS model" >> $(BUILD)/results.txt; \
	else tail -30 $(BUILD)/pytest.log; echo "FAIL model" >> $(BUILD)/results.txt; fi

# Full-width builds of the large units and the full-width top run, outside CI
full:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/results.txt
	@bash scripts/run_list.sh full
	@bash scripts/summary.sh $(BUILD)/results.txt dv/known_issues.txt

# BER points of the full group, then the implementation loss and tracking penalty from them
ber:
	@mkdir -p $(BUILD)
	@awk '$$1 == "full" && $$5 ~ /^ber_/ {print $$2, $$3, $$4, $$5}' dv/tests.txt | \
	  xargs -P $(JOBS) -L 1 bash scripts/run_test.sh
	@python3 dv/top/ber.py --build $(BUILD)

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

# Deliberate test bugs on copies of the RTL, the rows marked for CI
mutants:
	@if python3 scripts/mutants.py run; then echo "PASS mutants" >> $(BUILD)/results.txt; \
	else echo "FAIL mutants" >> $(BUILD)/results.txt; fi

clean:
	rm -rf $(BUILD)

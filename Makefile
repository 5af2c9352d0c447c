# Churu-XBAR make targets

SHELL := /bin/bash
BUILD ?= build
BUILDS := chx_top_8p chx_top_32p
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all lint elab test test-full test-sched-long occupancy timing mutants coverage clean ci

all: lint elab test

# Verilator -Wall and slang on each shipped build, Verible lint and format on every RTL file
lint:
	@for top in $(BUILDS); do \
	  echo "lint: verilator $$top"; \
	  verilator --lint-only -Wall rtl/lint/waivers.vlt -f rtl/chx.f -f rtl/chx_checkers.f --top-module $$top || exit 1; \
	  echo "lint: slang $$top"; \
	  slang -q --top $$top $$(python3 -c "import sys; sys.path.insert(0, 'dv'); from tb.runner import read_filelist; print(' '.join(str(p) for p in read_filelist('rtl/chx.f')))") || exit 1; \
	done
	@echo "lint: verible"
	@verible-verilog-lint --rules_config=.rules.verible_lint $$(git ls-files 'rtl/*.sv')
	@for file in $$(git ls-files 'rtl/*.sv'); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "lint: $$file is not formatted by verible-verilog-format"; exit 1; }; \
	done
	@echo "lint: PASS"

# Yosys elaboration checks on each shipped build
elab:
	@for top in $(BUILDS); do syn/elab.sh $$top $(BUILD)/elab/$$top || exit 1; done

# Unit and top-level tests that CI runs
test:
	python3 -m pytest -q -n $(JOBS) -m "not long" dv

# Every test, with the long acceptance runs
test-full:
	python3 -m pytest -q -n $(JOBS) dv

# Use case 1 at loads 0.90, 0.95 and 0.98
test-sched-long:
	python3 -m pytest -q -n 3 dv/tests/test_top_sched.py -k "sustained or occupancy"

# Max-weight reference, delay cost and loop model figures on the diagonal pattern
occupancy:
	python3 dv/model/occupancy_study.py

# Each long-path unit alone at the slow ASAP7 corner, 2,083 ps; the first failing unit stops the target
timing:
	syn/unit_timing.sh chx_auction $(BUILD)/timing/auction8 -G NPORTS=8 -f rtl/common/common.f -f rtl/auction/auction.f
	syn/unit_timing.sh chx_auction $(BUILD)/timing/auction32 -G NPORTS=32 -f rtl/common/common.f -f rtl/auction/auction.f
	syn/unit_timing.sh chx_weight $(BUILD)/timing/weight32 -G NPORTS=32 -f rtl/common/common.f -f rtl/weight/weight.f
	syn/unit_timing.sh chx_commit $(BUILD)/timing/commit32 -G NPORTS=32 -f rtl/common/common.f -f rtl/commit/commit.f
	syn/unit_timing.sh chx_link_rx $(BUILD)/timing/link_rx -f rtl/common/common.f -f rtl/link_rx/link_rx.f

# Planted faults, each applied to a copy of the RTL and run against its test
mutants:
	python3 dv/mutants/run.py --jobs $$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 ))

# Line and branch coverage per unit against 90% and the cover points, unit and 8-port top-level tests
coverage:
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs $(JOBS)

ci: lint elab test formal mutants

clean:
	rm -rf $(BUILD)
# SymbiYosys proofs of commit, slot_ctl, credit and fence, then each planted fault's counterexample
.PHONY: formal
formal:
	CHX_BUILD=$(abspath $(BUILD)) dv/formal/run.sh
	CHX_BUILD=$(abspath $(BUILD)) dv/formal/run.sh faults

# Churu-XBAR make targets

SHELL := /bin/bash
BUILD ?= build
BUILDS := chx_top_8p chx_top_32p
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all lint elab test test-full test-sched-long occupancy timing timing-auction-stages synth mutants coverage model pnr gate-test gate-test-port gate-reset clean ci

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

# Each long-path unit alone at the slow ASAP7 corner, 2,083 ps, and one 32-port crossbar slice; the first failing unit stops the target
timing:
	syn/unit_timing.sh chx_auction $(BUILD)/timing/auction8 -G NPORTS=8 -f rtl/common/common.f -f rtl/auction/auction.f
	syn/unit_timing.sh chx_weight $(BUILD)/timing/weight32 -G NPORTS=32 -f rtl/common/common.f -f rtl/weight/weight.f
	syn/unit_timing.sh chx_req_track $(BUILD)/timing/req_track32 -G NPORTS=32 -f rtl/common/common.f -f rtl/req_track/req_track.f
	syn/unit_timing.sh chx_commit $(BUILD)/timing/commit32 -G NPORTS=32 -f rtl/common/common.f -f rtl/commit/commit.f
	syn/unit_timing.sh chx_slot_ctl $(BUILD)/timing/slot_ctl32 -G NPORTS=32 -f rtl/common/common.f -f rtl/slot_ctl/slot_ctl.f
	syn/unit_timing.sh chx_credit $(BUILD)/timing/credit32 -G NPORTS=32 -f rtl/common/common.f -f rtl/credit/credit.f
	syn/unit_timing.sh chx_csr $(BUILD)/timing/csr32 -G NPORTS=32 -f rtl/common/common.f -f rtl/csr/csr.f
	syn/unit_timing.sh chx_xbar_slice_timing $(BUILD)/timing/xbar_slice32 -G NPORTS=32 -f rtl/common/common.f -f rtl/xbar/xbar.f syn/chx_xbar_slice_timing.sv
	syn/unit_timing.sh chx_link_rx $(BUILD)/timing/link_rx -f rtl/common/common.f -f rtl/link_rx/link_rx.f

# Each auction pipeline stage alone at 32 ports; the whole 32-port unit does not place in the memory of one build
timing-auction-stages:
	@for stage in 1 2 3 4; do \
	  syn/unit_timing.sh chx_auction_iter_wrap $(BUILD)/timing/auction32_stage$$stage -G NPORTS=32 -G STAGE=$$stage \
	    rtl/pkg/chx_pkg.sv rtl/auction/chx_auction_pkg.sv rtl/auction/chx_auction_value.sv \
	    rtl/auction/chx_auction_min_tree.sv rtl/auction/chx_auction_reduce.sv \
	    rtl/auction/chx_auction_increment.sv rtl/auction/chx_auction_assign.sv syn/auction_iter_wrap.sv || exit 1; \
	done

# Both builds synthesized unit by unit with the hierarchy kept and timed assembled at the slow ASAP7 corner
synth:
	syn/synth.sh chx_top_8p $(BUILD)/synth/chx_top_8p
	syn/synth.sh chx_top_32p $(BUILD)/synth/chx_top_32p

# Planted faults, each applied to a copy of the RTL and run against its test
mutants:
	python3 dv/mutants/run.py --jobs $$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 ))

# Line and branch coverage per unit against 90% and the cover points, unit and 8-port top-level tests
coverage:
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs $(JOBS)

ci: lint elab test formal mutants coverage

clean:
	rm -rf $(BUILD)
# SymbiYosys proofs of commit, slot_ctl, credit, fence and auction, then each planted fault's counterexample
.PHONY: formal
formal:
	CHX_BUILD=$(abspath $(BUILD)) dv/formal/run.sh
	CHX_BUILD=$(abspath $(BUILD)) dv/formal/run.sh faults

# Murphi models of the loop protocol and their counterexamples, outside CI
model:
	CHX_BUILD=$(abspath $(BUILD)) dv/murphi/run.sh

# Layout of each unit on ASAP7 at the WC and BC corners, then the results check, outside CI
PNR_RUNS ?= $(BUILD)/pnr
PNR_UNITS ?= link_rx link_tx xbar slot_ctl commit credit fence csr req_track weight auction
PNR_CORES ?= $(JOBS)
pnr:
	@status=0; CHX_PNR_RUNS=$(PNR_RUNS) NUM_CORES=$(PNR_CORES) syn/pnr/run.sh $(PNR_UNITS) || status=1; \
	python3 syn/pnr/report.py --runs $(PNR_RUNS) $(PNR_UNITS) && exit $$status

# Synthesized 8-port netlist on ASAP7 cells, kept hierarchical
$(BUILD)/gate/chx_top_8p.v:
	dv/gate/synth.sh $(BUILD)/gate

# Datapath bring-up and traffic test on the 8-port netlist in Verilator (needs more than 8 GB)
gate-test: $(BUILD)/gate/chx_top_8p.v
	python3 dv/gate/run_gate_test.py $(BUILD)/gate/chx_top_8p.v --build $(BUILD)/gate_sim

# link_rx and link_tx unit tests on their own synthesized netlists in Verilator
gate-test-port:
	@for unit in link_rx link_tx; do \
	  CHX_GATE_TOP=chx_$$unit dv/gate/synth.sh $(BUILD)/gate_port/$$unit || exit 1; \
	  python3 dv/gate/run_gate_test.py $(BUILD)/gate_port/$$unit/chx_$$unit.v --toplevel chx_$$unit \
	    --test dv/unit/$$unit/test_$$unit.py --testcase all --build $(BUILD)/gate_port/sim || exit 1; \
	done

# Reset from unknown state on the 8-port netlist in Icarus
gate-reset: $(BUILD)/gate/chx_top_8p.v
	dv/gate/reset_x.sh $(BUILD)/gate/chx_top_8p.v $(BUILD)/gate_reset

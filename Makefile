# Churu-XBAR make targets

SHELL := /bin/bash
BUILD ?= build
BUILDS := chx_top_8p chx_top_32p
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all lint elab test test-full test-sched-long occupancy timing timing-auction-stages synth mutants coverage model pnr gate-test gate-test-port gate-reset clean ci

all: lint elab test

# Verilator -Wall and slang on each build as simulated and on the 32-port build as synthesized, with the ASAP7
# register-file wrapper and macro models, then Verible lint and format on every RTL file
lint_asap7_rf = syn/pnr/asap7/chx_rf_1r1w.sv syn/pnr/asap7/fakeregfile_model.sv \
	$(synth_macros_chx_top_32p:%=syn/pnr/asap7/%.sv)
lint_files = $(patsubst rtl/common/chx_rf_1r1w.sv,$(or $2,rtl/common/chx_rf_1r1w.sv),$(call filelist,rtl/chx.f))
lint_build = echo "lint: verilator $1$3" && \
	verilator --lint-only -Wall rtl/lint/waivers.vlt $(call lint_files,$1,$2) $(call filelist,rtl/chx_checkers.f) \
	  --top-module $1 && \
	echo "lint: slang $1$3" && \
	slang -q --top $1 $(call lint_files,$1,$2)

lint:
	@$(foreach top,$(BUILDS),$(call lint_build,$(top)) && ) \
	  $(call lint_build,chx_top_32p,$(lint_asap7_rf), with the ASAP7 register files)
	@echo "lint: verible"
	@verible-verilog-lint --rules_config=.rules.verible_lint $$(git ls-files 'rtl/*.sv' 'syn/pnr/asap7/*.sv')
	@for file in $$(git ls-files 'rtl/*.sv' 'syn/pnr/asap7/*.sv'); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "lint: $$file is not formatted by verible-verilog-format"; exit 1; }; \
	done
	@echo "lint: PASS"

# Yosys elaboration checks on each shipped build
elab:
	@for top in $(BUILDS); do syn/elab.sh $$top $(BUILD)/elab/$$top || exit 1; done

# Unit and top-level tests that CI runs, then each simulator build's Verilator and C++ compile times
test:
	@rm -f $(BUILD)/build_times.txt; status=0; \
	CHX_BUILD=$(abspath $(BUILD)) python3 -m pytest -q -n $(JOBS) --dist worksteal --durations=10 -m "not long" dv || status=$$?; \
	echo "test: simulator builds"; cat $(BUILD)/build_times.txt 2>/dev/null; exit $$status

# Every test, with the long acceptance runs
test-full:
	python3 -m pytest -q -n $(JOBS) dv

# Use case 1 at loads 0.90, 0.95 and 0.98
test-sched-long:
	python3 -m pytest -q -n 3 dv/tests/test_top_sched.py -k "sustained or occupancy"

# Max-weight reference, delay cost and loop model figures on the diagonal pattern
occupancy:
	python3 dv/model/occupancy_study.py

# Every unit alone at the slow ASAP7 corner, 2,083 ps: each row runs, and the target fails at the end on any miss
common := -f rtl/common/common.f
TIMING_ROWS ?= link_rx link_tx xbar8 xbar_output32 slot_ctl32 commit8 commit32 credit32 csr32 fence32 \
	req_track8 req_track32 weight8 weight32 auction8 auction32 mc_track8 mc_track32
timing_link_rx       := chx_link_rx $(common) -f rtl/link_rx/link_rx.f
timing_link_tx       := chx_link_tx $(common) -f rtl/link_tx/link_tx.f
timing_xbar8         := chx_xbar -G NPORTS=8 $(common) -f rtl/xbar/xbar.f
timing_xbar_output32 := chx_xbar_output -G NPORTS=32 $(common) -f rtl/xbar/xbar.f
timing_slot_ctl32    := chx_slot_ctl -G NPORTS=32 $(common) -f rtl/slot_ctl/slot_ctl.f
timing_commit8       := chx_commit -G NPORTS=8 $(common) -f rtl/commit/commit.f
timing_commit32      := chx_commit -G NPORTS=32 $(common) -f rtl/commit/commit.f
timing_credit32      := chx_credit -G NPORTS=32 $(common) -f rtl/credit/credit.f
timing_csr32         := chx_csr -G NPORTS=32 $(common) -f rtl/csr/csr.f
timing_fence32       := chx_fence -G NPORTS=32 $(common) -f rtl/fence/fence.f
timing_req_track8    := chx_req_track -G NPORTS=8 $(common) -f rtl/req_track/req_track.f
timing_req_track32   := chx_req_track -G NPORTS=32 $(common) -f rtl/req_track/req_track.f
timing_weight8       := chx_weight -G NPORTS=8 $(common) -f rtl/weight/weight.f
timing_weight32      := chx_weight -G NPORTS=32 $(common) -f rtl/weight/weight.f
timing_auction8      := chx_auction -G NPORTS=8 $(common) -f rtl/auction/auction.f
timing_auction32     := chx_auction -G NPORTS=32 $(common) -f rtl/auction/auction.f
timing_mc_track8     := chx_mc_track -G NPORTS=8 $(common) -f rtl/mc_track/mc_track.f
timing_mc_track32    := chx_mc_track -G NPORTS=32 $(common) -f rtl/mc_track/mc_track.f

# One row; the 8-port crossbar is placed at 10% utilization so that its 8,364 pins fit
timing-%:
	CHX_UTILIZATION=$(if $(filter xbar8,$*),10,40) \
	  syn/unit_timing.sh $(firstword $(timing_$*)) $(BUILD)/timing/$* $(wordlist 2,99,$(timing_$*))

timing:
	@status=0; for row in $(TIMING_ROWS); do \
	  echo "timing: $$row"; $(MAKE) --no-print-directory timing-$$row || { echo "timing: $$row FAILED"; status=1; }; \
	done; exit $$status

# Each auction pipeline stage alone at 32 ports in a wrapper that gives every stage input its own flop.
# AUCTION_STAGES picks the stages to run.
AUCTION_STAGES ?= 1 2 3 4
timing-auction-stages:
	@status=0; for stage in $(AUCTION_STAGES); do \
	  syn/unit_timing.sh chx_auction_iter_wrap $(BUILD)/timing/auction32_stage$$stage -G NPORTS=32 -G STAGE=$$stage \
	    rtl/pkg/chx_pkg.sv rtl/auction/chx_auction_pkg.sv rtl/auction/chx_auction_rank.sv \
	    rtl/auction/chx_auction_value.sv \
	    rtl/auction/chx_auction_min_tree.sv rtl/auction/chx_auction_reduce.sv \
	    rtl/auction/chx_auction_increment.sv rtl/auction/chx_auction_assign.sv syn/auction_iter_wrap.sv \
	    || { echo "timing-auction-stages: stage $$stage FAILED"; status=1; }; \
	done; exit $$status

# Both builds synthesized unit by unit with the hierarchy kept, each unit timed alone and through its timing
# model, then the paths between units. SYNTH_UNITS builds and times the named units alone, without the assembly.
SYNTH_TOPS ?= chx_top_8p chx_top_32p
SYNTH_UNITS ?=
synth_inner_xbar := xbar_output
synth_inner_auction := auction_value auction_min_tree auction_reduce auction_increment auction_assign
synth_units := link_rx link_tx xbar_output xbar slot_ctl fence csr req_track weight $(synth_inner_auction) auction \
	commit credit
synth_top_units := $(filter-out $(synth_inner_xbar) $(synth_inner_auction),$(synth_units))
synth_rf_chx_top_32p := syn/pnr/asap7/chx_rf_1r1w.sv
synth_macros_chx_top_32p := fakeregfile_64x64 fakeregfile_128x64

# Expand file lists, with the ASAP7 register-file wrapper where the build asks for it
filelist = $(foreach entry,$(filter-out -f,$(file <$1)),$(if $(filter %.f,$(entry)),$(call filelist,$(entry)),$(entry)))
synth_files = $(patsubst rtl/common/chx_rf_1r1w.sv,$(or $(synth_rf_$1),rtl/common/chx_rf_1r1w.sv),$(foreach list,$2,$(call filelist,$(list))))
synth_list = rtl/common/common.f \
	$(or $(strip $(foreach group,xbar auction,$(if $(filter $2,$(synth_inner_$(group))),rtl/$(group)/$(group).f))),rtl/$2/$2.f)
synth_scripts = syn/synth.sh syn/asap7_setup.sh $(1:%=syn/synth_%.tcl)
synth_step = @CHX_OUT=$(BUILD)/synth/$1 CHX_TOP=$1 CHX_MACROS="$(synth_macros_$1)" CHX_NAME=$2 $5 \
	syn/synth.sh $3 syn/synth_$4.tcl $(BUILD)/synth/$1/$2.$3.log

# Buffer and time a netlist with the timing models of the units inside: build, name, netlist, design, models
define synth_timing_rules
$(BUILD)/synth/$1/$2.buffered.v: $3 $(5:%=$(BUILD)/synth/$1/%.timing) $(call synth_scripts,repair read)
	$(call synth_step,$1,$2,openroad,repair,CHX_DESIGN=$4 CHX_NETLIST=$3 CHX_MODELS="$5")

$(BUILD)/synth/$1/$2.timing: $(BUILD)/synth/$1/$2.buffered.v $(call synth_scripts,time read)
	$(call synth_step,$1,$2,sta,time,CHX_DESIGN=$4 CHX_NETLIST=$$< CHX_MODELS="$5")
endef

define synth_build_rules
$(BUILD)/synth/$1/elab.il: $(call synth_files,$1,rtl/chx.f) $(call synth_scripts,elab)
	$(call synth_step,$1,elab,yosys,elab,CHX_FILES="$$(abspath $$(filter %.sv,$$^))" CHX_UNITS="$(synth_units)")

$(foreach unit,$(synth_units),
$(BUILD)/synth/$1/$(unit).v: $(call synth_files,$1,$(call synth_list,$1,$(unit))) $(call synth_scripts,unit) syn/abc.constr \
		$(synth_inner_$(unit):%=$(BUILD)/synth/$1/%.v) | $(BUILD)/synth/$1/elab.il
	$(call synth_step,$1,$(unit),yosys,unit,CHX_INNER="$(synth_inner_$(unit))")
$(call synth_timing_rules,$1,$(unit),$(BUILD)/synth/$1/$(unit).v,chx_$(unit)_netlist,$(synth_inner_$(unit))))

$(BUILD)/synth/$1/glue.v: $(BUILD)/synth/$1/elab.il $(synth_units:%=$(BUILD)/synth/$1/%.v) $(call synth_scripts,unit) \
		syn/abc.constr
	$(call synth_step,$1,glue,yosys,unit,CHX_INNER="$(synth_units)")
$(call synth_timing_rules,$1,top,$(BUILD)/synth/$1/glue.v,$1,$(synth_top_units))

synth-$1: $(addprefix $(BUILD)/synth/$1/,$(if $(SYNTH_UNITS),$(SYNTH_UNITS:=.timing),top.timing))
	$(call synth_step,$1,synth,tclsh,summary,CHX_UNITS="$(or $(SYNTH_UNITS),$(synth_units))" \
	  CHX_ASSEMBLED=$(if $(SYNTH_UNITS),0,1))
endef

$(foreach top,$(BUILDS),$(eval $(call synth_build_rules,$(top))))
.PHONY: $(BUILDS:%=synth-%)
.DELETE_ON_ERROR:

synth: $(SYNTH_TOPS:%=synth-%)

# Planted faults, each applied to a copy of the RTL and run against its test
mutants:
	python3 dv/mutants/run.py --jobs $(JOBS)

# Line and branch coverage per unit against 90% and the cover points, unit and 8-port top-level tests
coverage:
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs $(JOBS)

ci: lint elab test formal mutants coverage

clean:
	rm -rf $(BUILD)
# SymbiYosys proofs of commit, slot_ctl, credit, fence and auction, then each planted fault's counterexample
.PHONY: formal
formal:
	CHX_BUILD=$(abspath $(BUILD)) CHX_FORMAL_JOBS=$$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 )) dv/formal/run.sh proofs faults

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

# Synthesized 8-port netlist on ASAP7 cells, one netlist per unit joined with the glue
$(BUILD)/gate/chx_top_8p.v: $(BUILD)/synth/chx_top_8p/glue.v $(synth_units:%=$(BUILD)/synth/chx_top_8p/%.v)
	mkdir -p $(@D)
	cat $^ > $@

# Every test_top_datapath case on the 8-port netlist in Verilator, each unit netlist built as its own library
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

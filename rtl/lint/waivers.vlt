`verilator_config
// The package holds constants and types that not every build uses
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/chx_pkg.sv"
// The reset synchronizer releases the asynchronous reset through flops clocked by clk, as intended
lint_off -rule SYNCASYNCNET -file "*rtl/common/chx_reset_sync.sv"
// The matching info's own valid bit duplicates the trace strobe
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/chx_top.sv" -match "*trace_info*"
// The sign fold needs only the generate half of the shared carry tree's result
lint_off -rule UNUSEDSIGNAL -file "*rtl/auction/chx_auction_pkg.sv" -match "*carry_group*"
// Checkers arm after the first reset through a simulation-only initial value
lint_off -rule PROCASSINIT -file "*_checker.sv" -match "*armed*"
// The checker's reference grant history is 14,560 bits on the 32-port build and is cleared as one vector
lint_off -rule WIDTHCONCAT -file "*rtl/slot_ctl/chx_slot_ctl_formal_checker.sv"

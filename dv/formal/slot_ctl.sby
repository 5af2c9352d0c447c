# Slot controller answers: the answer of every slot carries exactly the grant strobed L + 1 slots
# before it (ordering, nothing lost, duplicated or invented). NPORTS = 2, every L of the
# specification (2 to 64) fixed from reset, no latency apply, history of HIST_DEPTH = 128 rows.
# Unbounded proof by k-induction. The wrapper's invariants tie each history row to its reference
# row, so the induction closes at a depth that does not depend on L.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang chx_pkg.sv chx_rf_1r1w.sv chx_slot_ctl.sv slot_ctl_env.sv slot_ctl_props.sv --top chx_slot_ctl_props
prep -top chx_slot_ctl_props

[files]
chx_pkg.sv ../../rtl/pkg/chx_pkg.sv
chx_rf_1r1w.sv ../../rtl/common/chx_rf_1r1w.sv
chx_slot_ctl.sv ../../rtl/slot_ctl/chx_slot_ctl.sv
slot_ctl_env.sv
slot_ctl_props.sv

# Slot controller in-flight counters: each slot's answer carries exactly the grant strobed L + 1
# slots before it, and the in-flight counters equal the grants in flight, never underflow, and
# are zero 4L + 3 cycles after the last grant. NPORTS = 2, L = 2..8 fixed from reset, no latency
# apply. Unbounded proof by k-induction (depth 52, more than the 4L + 11 cycles a grant spends in
# the unit). slot_ctl.sby proves the answers for every L.
[options]
mode prove
depth 52

[engines]
smtbmc yices

[script]
read_slang chx_pkg.sv chx_rf_1r1w.sv chx_slot_ctl.sv slot_ctl_env.sv slot_ctl_count_props.sv --top chx_slot_ctl_count_props
prep -top chx_slot_ctl_count_props
# Map the history register files to flops. Kept as SMT arrays, the eight row groups slow every
# induction step, and the proof no longer finishes within its time limit.
memory_map

[files]
chx_pkg.sv ../../rtl/pkg/chx_pkg.sv
chx_rf_1r1w.sv ../../rtl/common/chx_rf_1r1w.sv
chx_slot_ctl.sv ../../rtl/slot_ctl/chx_slot_ctl.sv
slot_ctl_env.sv
slot_ctl_count_props.sv

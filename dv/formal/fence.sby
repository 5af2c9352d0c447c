# Fence: legal transitions and leaving the scheduled set within one slot (4 cycles)
# of link_up falling. NPORTS 2, unbounded proof by k-induction (depth 8).
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang chx_pkg.sv chx_fence.sv fence_props.sv --top chx_fence_props
prep -top chx_fence_props

[files]
chx_pkg.sv ../../rtl/pkg/chx_pkg.sv
chx_fence.sv ../../rtl/fence/chx_fence.sv
fence_props.sv

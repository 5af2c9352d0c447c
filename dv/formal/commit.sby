# Commit: every grant set is a partial permutation, no grant to or from an unscheduled port, and a
# VOQ holding one cell is granted once (scoreboard, DR-4). NPORTS = 4, unbounded proof by
# k-induction (depth 28).
[options]
mode prove
depth 28

[engines]
smtbmc yices

[script]
read_slang chx_pkg.sv chx_commit_pick.sv chx_commit.sv commit_props.sv --top chx_commit_props -G NPORTS=4
prep -top chx_commit_props

[files]
chx_pkg.sv ../../rtl/pkg/chx_pkg.sv
chx_commit_pick.sv ../../rtl/commit/chx_commit_pick.sv
chx_commit.sv ../../rtl/commit/chx_commit.sv
commit_props.sv

# Auction: exclusive ownership. In every context no output is held by two inputs, no input holds
# two outputs and every held output is a port of the build, and every delivered matching is a
# partial permutation. NPORTS = 8 (the small build), free weights, pair counts, epsilon and
# fence mask. Unbounded proof by k-induction (depth 20, more than the 16-cycle frame).
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang chx_pkg.sv chx_auction_pkg.sv chx_auction_rank.sv chx_auction_value.sv chx_auction_min_tree.sv chx_auction_reduce.sv chx_auction_increment.sv chx_auction_assign.sv chx_auction.sv auction_props.sv auction_owner_props.sv --top chx_auction_props -G NPORTS=8
prep -top chx_auction_props

[files]
chx_pkg.sv ../../rtl/pkg/chx_pkg.sv
chx_auction_pkg.sv ../../rtl/auction/chx_auction_pkg.sv
chx_auction_rank.sv ../../rtl/auction/chx_auction_rank.sv
chx_auction_value.sv ../../rtl/auction/chx_auction_value.sv
chx_auction_min_tree.sv ../../rtl/auction/chx_auction_min_tree.sv
chx_auction_reduce.sv ../../rtl/auction/chx_auction_reduce.sv
chx_auction_increment.sv ../../rtl/auction/chx_auction_increment.sv
chx_auction_assign.sv ../../rtl/auction/chx_auction_assign.sv
chx_auction.sv ../../rtl/auction/chx_auction.sv
auction_props.sv
auction_owner_props.sv

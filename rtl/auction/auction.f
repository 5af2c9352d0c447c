rtl/auction/chx_auction_pkg.sv
rtl/auction/chx_auction_rank.sv
rtl/auction/chx_auction_value.sv
rtl/auction/chx_auction_min_tree.sv
rtl/auction/chx_auction_reduce.sv
rtl/auction/chx_auction_increment.sv
rtl/auction/chx_auction_assign.sv
rtl/auction/chx_auction.sv

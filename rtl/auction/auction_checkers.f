rtl/auction/chx_auction_checker.sv
rtl/auction/chx_auction_formal_checker.sv
rtl/auction/chx_auction_reduce_checker.sv
rtl/auction/chx_auction_increment_checker.sv

rtl/auction/chx_auction_checker.sv
rtl/auction/chx_auction_formal_checker.sv

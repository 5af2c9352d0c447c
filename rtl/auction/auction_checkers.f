rtl/auction/chx_auction_checker.sv

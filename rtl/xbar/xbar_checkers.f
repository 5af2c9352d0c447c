rtl/xbar/chx_xbar_checker.sv

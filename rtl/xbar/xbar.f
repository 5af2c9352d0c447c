rtl/xbar/chx_xbar.sv

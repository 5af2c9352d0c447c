rtl/xbar/chx_xbar_output.sv
rtl/xbar/chx_xbar.sv

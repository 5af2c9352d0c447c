rtl/xbar/chx_xbar_checker.sv
rtl/xbar/chx_xbar_output_checker.sv

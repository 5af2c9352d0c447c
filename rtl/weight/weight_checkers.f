rtl/weight/chx_weight_checker.sv

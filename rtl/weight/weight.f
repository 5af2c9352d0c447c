rtl/weight/chx_weight.sv

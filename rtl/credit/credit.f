rtl/credit/chx_credit.sv

rtl/credit/chx_credit_checker.sv

rtl/credit/chx_credit_checker.sv
rtl/credit/chx_credit_formal_checker.sv

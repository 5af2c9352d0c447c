rtl/csr/chx_csr_checker.sv

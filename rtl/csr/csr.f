rtl/csr/chx_csr.sv

rtl/csr/chx_csr_pkg.sv
rtl/csr/chx_csr_counters.sv
rtl/csr/chx_csr_irq.sv
rtl/csr/chx_csr.sv

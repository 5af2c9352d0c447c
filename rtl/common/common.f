rtl/pkg/chx_pkg.sv
rtl/common/chx_rf_1r1w.sv
rtl/common/chx_reset_sync.sv

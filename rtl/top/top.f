rtl/top/chx_port_datapath.sv
rtl/top/chx_sched_core.sv
rtl/top/chx_top.sv
rtl/top/chx_top_8p.sv
rtl/top/chx_top_32p.sv

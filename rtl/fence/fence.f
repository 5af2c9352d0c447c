rtl/fence/chx_fence.sv

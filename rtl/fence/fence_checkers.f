rtl/fence/chx_fence_checker.sv

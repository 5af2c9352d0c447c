rtl/fence/chx_fence_checker.sv
rtl/fence/chx_fence_formal_checker.sv

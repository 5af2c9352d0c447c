rtl/slot_ctl/chx_slot_ctl_checker.sv
rtl/slot_ctl/chx_slot_ctl_formal_checker.sv

rtl/slot_ctl/chx_slot_ctl.sv

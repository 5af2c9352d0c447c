rtl/link_tx/chx_link_tx.sv

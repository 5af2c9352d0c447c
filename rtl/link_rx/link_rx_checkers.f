rtl/link_rx/chx_link_rx_checker.sv

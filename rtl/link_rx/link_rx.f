rtl/link_rx/chx_link_rx_crc16.sv
rtl/link_rx/chx_link_rx_crc32.sv
rtl/link_rx/chx_link_rx_window.sv
rtl/link_rx/chx_link_rx.sv

rtl/req_track/chx_req_track.sv

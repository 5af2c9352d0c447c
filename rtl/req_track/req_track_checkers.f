rtl/req_track/chx_req_track_checker.sv

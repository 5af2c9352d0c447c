rtl/mc_track/chx_mc_track_queue_checker.sv

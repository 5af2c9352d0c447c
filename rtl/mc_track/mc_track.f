rtl/mc_track/chx_mc_track_pkg.sv
rtl/mc_track/chx_mc_track_queue.sv
rtl/mc_track/chx_mc_track_input.sv
rtl/mc_track/chx_mc_track_groups.sv
rtl/mc_track/chx_mc_track.sv

rtl/coverage/chx_slot_ctl_cover.sv
rtl/coverage/chx_fence_cover.sv
rtl/coverage/chx_req_track_cover.sv
rtl/coverage/chx_credit_cover.sv
rtl/coverage/chx_auction_cover.sv
rtl/coverage/chx_commit_cover.sv

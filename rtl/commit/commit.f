rtl/commit/chx_commit_pick.sv
rtl/commit/chx_commit.sv

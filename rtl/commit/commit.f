rtl/commit/chx_commit.sv

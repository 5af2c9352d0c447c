rtl/commit/chx_commit_checker.sv

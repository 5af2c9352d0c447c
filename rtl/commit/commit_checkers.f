rtl/commit/chx_commit_checker.sv
rtl/commit/chx_commit_formal_checker.sv

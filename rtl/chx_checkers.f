-f rtl/link_rx/link_rx_checkers.f
-f rtl/xbar/xbar_checkers.f
-f rtl/link_tx/link_tx_checkers.f
-f rtl/slot_ctl/slot_ctl_checkers.f
-f rtl/fence/fence_checkers.f
-f rtl/csr/csr_checkers.f
-f rtl/req_track/req_track_checkers.f
-f rtl/weight/weight_checkers.f
-f rtl/commit/commit_checkers.f
-f rtl/credit/credit_checkers.f
-f rtl/auction/auction_checkers.f

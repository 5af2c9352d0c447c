-f rtl/common/common.f
-f rtl/link_rx/link_rx.f
-f rtl/xbar/xbar.f
-f rtl/link_tx/link_tx.f
-f rtl/slot_ctl/slot_ctl.f
-f rtl/fence/fence.f
-f rtl/csr/csr.f
-f rtl/req_track/req_track.f
-f rtl/weight/weight.f
-f rtl/auction/auction.f
-f rtl/commit/commit.f
-f rtl/credit/credit.f
-f rtl/top/top.f

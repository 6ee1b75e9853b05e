-f rtl/common/files.f
-f rtl/ctl/files.f
-f rtl/sched/files.f
-f rtl/rdma/files.f
-f rtl/wdma/files.f
-f rtl/swm/files.f
-f rtl/cur/files.f
-f rtl/mvp/files.f
-f rtl/ime/files.f
-f rtl/fme/files.f
-f rtl/bip/files.f
-f rtl/agg/files.f
rtl/wme_top.sv

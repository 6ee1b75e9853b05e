-f rtl/common/files.f
-f rtl/sched/files.f
dv/unit/sched/tb_wme_sched.sv

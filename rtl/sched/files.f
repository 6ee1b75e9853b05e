rtl/sched/wme_sched_pkg.sv
rtl/sched/wme_sched_start.sv
rtl/sched/wme_sched_stripe.sv
rtl/sched/wme_sched_window.sv
rtl/sched/wme_sched_walk.sv
rtl/sched/wme_sched_cur.sv
rtl/sched/wme_sched.sv

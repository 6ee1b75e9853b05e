-f rtl/common/files.f
-f rtl/swm/files.f
dv/unit/swm/tb_wme_swm.sv
dv/formal/swm/wme_swm_slots_sva.sv

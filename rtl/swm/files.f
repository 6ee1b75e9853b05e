rtl/swm/wme_swm_pkg.sv
rtl/swm/wme_swm_slots.sv
rtl/swm/wme_swm_fill.sv
rtl/swm/wme_swm_write.sv
rtl/swm/wme_swm_copy.sv
rtl/swm/wme_swm.sv

rtl/agg/wme_agg_pkg.sv
rtl/agg/wme_agg_front.sv
rtl/agg/wme_agg_cost.sv
rtl/agg/wme_agg_bank.sv
rtl/agg/wme_agg_merge.sv
rtl/agg/wme_agg_close.sv
rtl/agg/wme_agg_area.sv
rtl/agg/wme_agg.sv

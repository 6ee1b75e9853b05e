-f rtl/common/files.f
-f rtl/agg/files.f
dv/unit/agg/tb_wme_agg_pkg.sv
dv/unit/agg/tb_wme_agg.sv
dv/formal/agg/wme_agg_sva.sv

rtl/mvp/wme_mvp_pkg.sv
rtl/mvp/wme_mvp_records.sv
rtl/mvp/wme_mvp_search.sv
rtl/mvp/wme_mvp_buffers.sv
rtl/mvp/wme_mvp_center.sv
rtl/mvp/wme_mvp.sv

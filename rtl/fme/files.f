rtl/fme/wme_fme_pkg.sv
rtl/fme/wme_fme_planes.sv
rtl/fme/wme_fme_views.sv
rtl/fme/wme_fme_views_level1.sv
rtl/fme/wme_fme_views_levels23.sv
rtl/fme/wme_fme_filter.sv
rtl/fme/wme_fme_geometry.sv
rtl/fme/wme_fme_sad.sv
rtl/fme/wme_fme_select.sv
-f rtl/fme/chroma.f
rtl/fme/wme_fme.sv

rtl/fme/wme_fme_pkg.sv
rtl/fme/wme_fme_planes.sv
rtl/fme/wme_fme_filter.sv
rtl/fme/wme_fme_geometry.sv
rtl/fme/wme_fme_sad.sv
rtl/fme/wme_fme_select.sv
rtl/fme/wme_fme.sv

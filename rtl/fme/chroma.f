rtl/fme/wme_fme_chroma_pkg.sv
rtl/fme/wme_fme_chroma_fetch.sv
rtl/fme/wme_fme_chroma_filter.sv
rtl/fme/wme_fme_chroma_lanes.sv
rtl/fme/wme_fme_chroma_narrow.sv
rtl/fme/wme_fme_chroma.sv

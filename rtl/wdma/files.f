rtl/wdma/wme_wdma.sv

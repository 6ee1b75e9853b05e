rtl/bip/wme_bip.sv

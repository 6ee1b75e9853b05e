rtl/wme_pkg.sv
rtl/common/wme_fifo.sv
rtl/common/wme_ram_1r1w.sv
rtl/common/wme_ram_1rw.sv
rtl/common/wme_rr_arbiter.sv
rtl/common/wme_lambda_table.sv

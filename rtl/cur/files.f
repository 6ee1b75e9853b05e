rtl/cur/wme_cur.sv

rtl/ime/wme_ime_pkg.sv
rtl/ime/wme_ime_sad_tree.sv
rtl/ime/wme_ime_cost.sv
rtl/ime/wme_ime_minima.sv
rtl/ime/wme_ime_issue.sv
rtl/ime/wme_ime.sv

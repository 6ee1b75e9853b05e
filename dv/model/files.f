dv/model/wme_model_pkg.sv
dv/model/tb_wme_model.sv

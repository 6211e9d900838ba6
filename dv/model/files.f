dv/model/lul_model_pkg.sv

dv/model/flw_model_dpi_pkg.sv
dv/model/tb_model_ldpc.sv

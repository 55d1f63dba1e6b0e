dv/model/tb_model_ldpc.sv

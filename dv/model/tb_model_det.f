dv/model/tb_model_det.sv

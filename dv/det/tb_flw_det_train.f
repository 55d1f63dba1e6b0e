-f rtl/det/flw_det.f
dv/det/tb_flw_det_train.sv

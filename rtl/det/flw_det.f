rtl/flw_pkg.sv
rtl/flw_code_pkg.sv
rtl/det/flw_det_pkg.sv
rtl/det/flw_det_train_pkg.sv
rtl/common/flw_ram_pkg.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/flw_ram_1r1w.sv
rtl/det/flw_det_const.sv
rtl/det/flw_det_bm.sv
rtl/det/flw_det_acs.sv
rtl/det/flw_det_llr.sv
rtl/det/flw_det_store.sv
rtl/det/flw_det_window.sv
rtl/det/flw_det_engine.sv
rtl/det/flw_det_train.sv
rtl/det/flw_det_pass.sv
rtl/det/flw_det.sv

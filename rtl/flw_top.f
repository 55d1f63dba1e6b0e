rtl/flw_pkg.sv
rtl/flw_code_pkg.sv
rtl/regs/flw_regs_pkg.sv
rtl/itr/flw_farrow_pkg.sv
rtl/det/flw_det_pkg.sv
rtl/det/flw_det_train_pkg.sv
rtl/eq/flw_eq_pkg.sv
rtl/fe/flw_fe_pkg.sv
rtl/itr/flw_itr_pkg.sv
rtl/ldpc/flw_ldpc_pkg.sv
rtl/sched/flw_sched_pkg.sv
rtl/servo/flw_servo_pkg.sv
rtl/sync/flw_sync_pkg.sv
rtl/wr/flw_wr_pkg.sv
rtl/common/flw_crc64.sv
rtl/common/flw_fifo.sv
rtl/common/flw_ram_pkg.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/flw_ram_1r1w.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/flw_ram_sp.sv
rtl/common/flw_scrambler.sv
rtl/buf/flw_buf_merge.sv
rtl/buf/flw_buf.sv
rtl/det/flw_det.sv
rtl/det/flw_det_acs.sv
rtl/det/flw_det_bm.sv
rtl/det/flw_det_const.sv
rtl/det/flw_det_store.sv
rtl/det/flw_det_window.sv
rtl/det/flw_det_engine.sv
rtl/det/flw_det_train.sv
rtl/det/flw_det_pass.sv
rtl/det/flw_det_llr.sv
rtl/eq/flw_eq_lms.sv
rtl/eq/flw_eq.sv
rtl/fe/flw_fe.sv
rtl/fmt/flw_fmt.sv
rtl/itr/flw_itr.sv
rtl/itr/flw_itr_acq.sv
rtl/itr/flw_itr_cordic.sv
rtl/itr/flw_itr_gearbox.sv
rtl/itr/flw_itr_interp.sv
rtl/itr/flw_itr_phase.sv
rtl/itr/flw_itr_ted.sv
rtl/ldpc/flw_ldpc.sv
rtl/ldpc/flw_ldpc_sum.sv
rtl/ldpc/flw_ldpc_cnu.sv
rtl/ldpc/flw_ldpc_check.sv
rtl/ldpc/flw_ldpc_ctrl.sv
rtl/ldpc/flw_ldpc_pipe.sv
rtl/ldpc/flw_ldpc_rebuild.sv
rtl/ldpc/flw_ldpc_bank.sv
rtl/ldpc/flw_ldpc_shifter.sv
rtl/ldpc/flw_ldpc_syndrome.sv
rtl/regs/flw_regs.sv
rtl/sched/flw_sched_avg.sv
rtl/sched/flw_sched.sv
rtl/servo/flw_servo.sv
rtl/servo/flw_servo_cordic.sv
rtl/servo/flw_servo_dft.sv
rtl/servo/flw_servo_divider.sv
rtl/servo/flw_servo_mark.sv
rtl/sync/flw_sync.sv
rtl/sync/flw_sync_capture.sv
rtl/wr/flw_wr.sv
rtl/wr/flw_wr_coder.sv
rtl/wr/flw_wr_in.sv
rtl/wr/flw_wr_out.sv
rtl/flw_top.sv

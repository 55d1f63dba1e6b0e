rtl/flw_pkg.sv
rtl/flw_code_pkg.sv
rtl/ldpc/flw_ldpc_pkg.sv
rtl/common/flw_ram_pkg.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/flw_ram_1r1w.sv
rtl/ldpc/flw_ldpc_shifter.sv
rtl/ldpc/flw_ldpc_rebuild.sv
rtl/ldpc/flw_ldpc_bank.sv
rtl/ldpc/flw_ldpc_sum.sv
rtl/ldpc/flw_ldpc_cnu.sv
rtl/ldpc/flw_ldpc_check.sv
rtl/ldpc/flw_ldpc_syndrome.sv
rtl/ldpc/flw_ldpc_ctrl.sv
rtl/ldpc/flw_ldpc_pipe.sv
rtl/ldpc/flw_ldpc.sv

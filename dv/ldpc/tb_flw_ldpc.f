dv/ldpc/flw_ldpc_ref_pkg.sv
dv/ldpc/tb_flw_ldpc.sv

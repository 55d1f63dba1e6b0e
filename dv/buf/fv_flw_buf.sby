# =============================================================================
# fv_flw_buf.sby : k-induction proof of the buffer's access routing
# =============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_flw_buf flw_pkg.sv flw_code_pkg.sv fv_flw_ram_sp.sv flw_buf_merge.sv flw_buf.sv fv_flw_buf_props.sv fv_flw_buf_bind.sv fv_flw_buf.sv
prep -top fv_flw_buf

[files]
../../rtl/flw_pkg.sv
../../rtl/flw_code_pkg.sv
../../rtl/buf/flw_buf_merge.sv
../../rtl/buf/flw_buf.sv
fv_flw_ram_sp.sv
fv_flw_buf_props.sv
fv_flw_buf_bind.sv
fv_flw_buf.sv

# =============================================================================
# fv_flw_fmt.sby : proofs of the read formatter's framing
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D FV_INVARIANTS --top fv_flw_fmt flw_pkg.sv flw_code_pkg.sv flw_crc64.sv flw_scrambler.sv flw_fmt.sv fv_flw_fmt_props.sv fv_flw_fmt_bind.sv fv_flw_fmt.sv
~prove: read_slang -D FORMAL --top fv_flw_fmt flw_pkg.sv flw_code_pkg.sv flw_crc64.sv flw_scrambler.sv flw_fmt.sv fv_flw_fmt_props.sv fv_flw_fmt_bind.sv fv_flw_fmt.sv
prep -top fv_flw_fmt

[files]
../../rtl/flw_pkg.sv
../../rtl/flw_code_pkg.sv
../../rtl/common/flw_crc64.sv
../../rtl/common/flw_scrambler.sv
../../rtl/fmt/flw_fmt.sv
fv_flw_fmt_props.sv
fv_flw_fmt_bind.sv
fv_flw_fmt.sv

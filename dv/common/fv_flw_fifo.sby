# =============================================================================
# fv_flw_fifo.sby : unbounded proof of the common FIFO properties
# =============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top fv_flw_fifo flw_fifo.sv fv_flw_fifo_props.sv fv_flw_fifo_bind.sv fv_flw_fifo.sv
prep -top fv_flw_fifo

[files]
../../rtl/common/flw_fifo.sv
fv_flw_fifo_props.sv
fv_flw_fifo_bind.sv
fv_flw_fifo.sv

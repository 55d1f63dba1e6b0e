rtl/flw_pkg.sv
rtl/flw_code_pkg.sv
rtl/sync/flw_sync_pkg.sv
rtl/common/flw_fifo.sv
rtl/sync/flw_sync_capture.sv
rtl/sync/flw_sync.sv
dv/sync/tb_flw_sync.sv

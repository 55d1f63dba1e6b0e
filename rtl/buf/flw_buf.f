rtl/flw_pkg.sv
rtl/flw_code_pkg.sv
rtl/common/flw_ram_pkg.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/flw_ram_sp.sv
rtl/buf/flw_buf_merge.sv
rtl/buf/flw_buf.sv

rtl/flw_pkg.sv
rtl/common/flw_ram_pkg.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/flw_ram_sp.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/flw_ram_1r1w.sv
rtl/common/flw_fifo.sv
rtl/common/flw_crc64.sv
rtl/common/flw_scrambler.sv

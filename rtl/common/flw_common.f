rtl/flw_pkg.sv
rtl/common/flw_ram_sp.sv
rtl/common/flw_ram_1r1w.sv
rtl/common/flw_fifo.sv
rtl/common/flw_crc64.sv
rtl/common/flw_scrambler.sv

rtl/flw_pkg.sv
rtl/flw_code_pkg.sv
rtl/wr/flw_wr_pkg.sv
rtl/common/flw_fifo.sv
rtl/common/flw_crc64.sv
rtl/common/flw_scrambler.sv
rtl/wr/flw_wr_in.sv
rtl/wr/flw_wr_coder.sv
rtl/wr/flw_wr_out.sv
rtl/wr/flw_wr.sv

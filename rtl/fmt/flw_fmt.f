rtl/flw_pkg.sv
rtl/flw_code_pkg.sv
rtl/common/flw_crc64.sv
rtl/common/flw_scrambler.sv
rtl/fmt/flw_fmt.sv

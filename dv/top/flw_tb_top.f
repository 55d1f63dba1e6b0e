+incdir+dv/top
dv/top/flw_tb_if.sv
dv/top/flw_tb_pkg.sv
dv/top/flw_tb_plant_pkg.sv
dv/top/flw_tb_ctrl_pkg.sv
dv/top/flw_tb_probes.sv
dv/top/flw_tb_eq_probe.sv
dv/model/flw_avg_dpi_pkg.sv
dv/top/flw_tb_avg_probe.sv
dv/top/flw_tb_avg_timing.sv
dv/top/flw_tb_top.sv

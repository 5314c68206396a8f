dv/cfg/brd_cfg_z24_p8_pkg.sv
dv/cfg/brd_code_z24_c30_pkg.sv

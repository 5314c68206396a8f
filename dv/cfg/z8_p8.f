dv/cfg/brd_cfg_z8_p8_pkg.sv
dv/cfg/brd_code_z8_c30_pkg.sv

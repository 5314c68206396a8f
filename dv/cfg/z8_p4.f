dv/cfg/brd_cfg_z8_p4_pkg.sv
dv/cfg/brd_code_z8_c30_pkg.sv

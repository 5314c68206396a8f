// Formal configuration and its code table, then the units
formal/brd_cfg_formal_pkg.sv
dv/cfg/brd_code_z4_c4_pkg.sv
-f rtl/brd_units.f

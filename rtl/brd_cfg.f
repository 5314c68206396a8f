// Shipped configuration and its code table
rtl/brd_cfg_pkg.sv
rtl/brd_code_pkg.sv

// Back testbench: ZPS, mark search, sector output and registers, with their checkers
+incdir+dv/eq/unit/back
rtl/eq/brd_eq_pkg.sv
rtl/eq/brd_eq_zps.sv
rtl/eq/brd_eq_sync.sv
rtl/eq/brd_eq_out_fifo.sv
rtl/eq/brd_eq_out.sv
rtl/eq/brd_eq_regs.sv
dv/eq/checkers/brd_eq_out_checker.sv
dv/eq/checkers/brd_eq_out_bind.sv
dv/eq/checkers/brd_eq_regs_checker.sv
dv/eq/checkers/brd_eq_regs_bind.sv
dv/eq/unit/back/brd_eq_back_tb.sv

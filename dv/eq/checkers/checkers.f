// Bound checkers of the equalizer, each module with its bind
dv/eq/checkers/brd_eq_port_checker.sv
dv/eq/checkers/brd_eq_core_checker.sv
dv/eq/checkers/brd_eq_core_bind.sv
dv/eq/checkers/brd_eq_in_checker.sv
dv/eq/checkers/brd_eq_in_bind.sv
dv/eq/checkers/brd_eq_nco_checker.sv
dv/eq/checkers/brd_eq_nco_bind.sv
dv/eq/checkers/brd_eq_out_checker.sv
dv/eq/checkers/brd_eq_out_bind.sv
dv/eq/checkers/brd_eq_regs_checker.sv
dv/eq/checkers/brd_eq_regs_bind.sv
dv/eq/checkers/brd_eq_formal_rules_checker.sv
dv/eq/checkers/brd_eq_formal_rules_bind.sv
dv/eq/checkers/brd_eq_cover_checker.sv

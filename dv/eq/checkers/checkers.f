// Bound checkers of the equalizer, each module with its bind
dv/eq/checkers/brd_eq_port_checker.sv
dv/eq/checkers/brd_eq_core_checker.sv
dv/eq/checkers/brd_eq_core_bind.sv

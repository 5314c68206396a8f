// Bound checkers of the equalizer, each module with its bind
dv/eq/checkers/brd_eq_port_checker.sv

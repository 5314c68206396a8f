// Bound checkers, each followed by its bind
dv/checkers/brd_in_checker.sv
dv/checkers/brd_in_bind.sv
dv/checkers/brd_mem_checker.sv
dv/checkers/brd_mem_bind.sv
dv/checkers/brd_vnu_checker.sv
dv/checkers/brd_vnu_bind.sv
dv/checkers/brd_cnu_checker.sv
dv/checkers/brd_cnu_bind.sv
dv/checkers/brd_sched_checker.sv
dv/checkers/brd_sched_bind.sv
dv/checkers/brd_term_checker.sv
dv/checkers/brd_term_bind.sv
dv/checkers/brd_out_checker.sv
dv/checkers/brd_out_bind.sv

// Bound checkers of the detector units, each module followed by its bind
dv/det/checkers/brd_det_in_checker.sv
dv/det/checkers/brd_det_in_bind.sv
dv/det/checkers/brd_det_acs_checker.sv
dv/det/checkers/brd_det_acs_bind.sv
dv/det/checkers/brd_det_engine_checker.sv
dv/det/checkers/brd_det_engine_bind.sv
dv/det/checkers/brd_det_out_checker.sv
dv/det/checkers/brd_det_out_bind.sv
dv/det/checkers/brd_det_regs_checker.sv
dv/det/checkers/brd_det_regs_bind.sv
dv/det/checkers/brd_det_top_checker.sv
dv/det/checkers/brd_det_top_bind.sv

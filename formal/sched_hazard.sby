[tasks]
check
cover

[options]
check: mode bmc
check: depth 135
cover: mode cover
cover: depth 50

[engines]
check: abc bmc3
cover: smtbmc yices

[script]
read_slang -f formal/formal.f formal/brd_formal_retire_model.sv formal/brd_formal_sched_hazard.sv --top brd_formal_sched_hazard
prep -top brd_formal_sched_hazard

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

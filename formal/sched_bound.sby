[tasks]
check
cover

[options]
check: mode bmc
check: depth 158
cover: mode cover
cover: depth 60

[engines]
check: abc bmc3
cover: btor btormc

[script]
read_slang -D BRD_FORMAL_SCHED_BOUND -f formal/formal.f formal/brd_formal_retire_model.sv formal/brd_formal_sched_hazard.sv --top brd_formal_sched_hazard
prep -top brd_formal_sched_hazard
cover: chformal -assert -remove

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

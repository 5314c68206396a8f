[tasks]
check
cover

[options]
check: mode prove
check: depth 2
cover: mode cover
cover: depth 130

[engines]
check: smtbmc bitwuzla
cover: btor btormc

[script]
cover: read_slang -D BRD_FORMAL_SCHED_COVER -f formal/formal.f formal/brd_formal_retire_model.sv formal/brd_formal_sched_hazard.sv --top brd_formal_sched_hazard
check: read_slang -f formal/formal.f formal/brd_formal_retire_model.sv formal/brd_formal_sched_hazard.sv --top brd_formal_sched_hazard
prep -top brd_formal_sched_hazard
cover: chformal -assert -remove

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

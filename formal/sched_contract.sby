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
cover: smtbmc yices

[script]
check: read_slang -f formal/formal.f formal/brd_formal_retire_model.sv formal/brd_formal_sched_hazard.sv formal/brd_formal_sched_env.sv formal/brd_formal_sched_contract.sv --top brd_formal_sched_contract
cover: read_slang -D BRD_FORMAL_COVER -f formal/formal.f formal/brd_formal_retire_model.sv formal/brd_formal_sched_hazard.sv formal/brd_formal_sched_env.sv formal/brd_formal_sched_contract.sv --top brd_formal_sched_contract
prep -top brd_formal_sched_contract
cover: chformal -assert -remove
cover: chformal -cover -remove c:u_env.u_hazard.*

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

[tasks]
base
check
cover

[options]
base: mode bmc
base: depth 50
check: mode prove
check: depth 2
cover: mode cover
cover: depth 50

[engines]
base: abc bmc3
check: smtbmc bitwuzla
cover: btor btormc

[script]
read_slang -f formal/formal.f formal/brd_formal_retire_model.sv formal/brd_formal_sched_hazard.sv formal/brd_formal_sched_env.sv formal/brd_formal_sched_contract.sv --top brd_formal_sched_contract
prep -top brd_formal_sched_contract
cover: chformal -assert -remove
cover: chformal -cover -remove c:u_env.u_hazard.*
base: chformal -assert -remove c:*lemma*

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

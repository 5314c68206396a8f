[tasks]
check
cover

[options]
check: mode bmc
check: depth 135
cover: mode cover
cover: depth 130

[engines]
check: abc bmc3
cover: smtbmc yices

[script]
check: read_slang -f formal/formal.f formal/brd_formal_retire_model.sv formal/brd_formal_term_handshake.sv formal/brd_formal_sched_env.sv formal/brd_formal_sched_contract.sv --top brd_formal_sched_contract
cover: read_slang -D BRD_FORMAL_COVER -f formal/formal.f formal/brd_formal_retire_model.sv formal/brd_formal_term_handshake.sv formal/brd_formal_sched_env.sv formal/brd_formal_sched_contract.sv --top brd_formal_sched_contract
prep -top brd_formal_sched_contract

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

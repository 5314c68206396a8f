[tasks]
check
cover

[options]
check: mode prove
check: depth 2
cover: mode cover
cover: depth 4

[engines]
check: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -f formal/formal.f formal/brd_formal_retire_model.sv formal/brd_formal_sched_shift.sv --top brd_formal_sched_shift
prep -top brd_formal_sched_shift

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

[options]
mode bmc
depth 172

[engines]
abc bmc3

[script]
read_slang -D BRD_FORMAL_SCHED_BOUND -f formal/formal.f formal/brd_formal_retire_model.sv formal/brd_formal_sched_hazard.sv --top brd_formal_sched_hazard
prep -top brd_formal_sched_hazard

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

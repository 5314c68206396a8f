[tasks]
check
cover

[options]
check: mode prove
cover: mode cover
cover: depth 30

[engines]
check: abc pdr
cover: smtbmc yices

[script]
read_slang -f formal/formal.f formal/brd_formal_out_order.sv --top brd_formal_out_order
prep -top brd_formal_out_order
cutpoint w:u_out.beat_data_r3

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

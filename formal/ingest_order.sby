[tasks]
check
cover

[options]
check: mode prove
check: depth 4
cover: mode cover
cover: depth 45

[engines]
check: smtbmc yices
cover: smtbmc yices

[script]
read_slang -f formal/formal.f formal/brd_formal_ingest_order.sv --top brd_formal_ingest_order
prep -top brd_formal_ingest_order

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

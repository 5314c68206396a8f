[tasks]
base
check
cover

[options]
base: mode bmc
base: depth 14
check: mode prove
check: depth 4
cover: mode cover
cover: depth 45

[engines]
base: smtbmc yices
check: smtbmc yices
cover: smtbmc yices

[script]
read_slang -f formal/formal.f formal/brd_formal_ingest_order.sv --top brd_formal_ingest_order
prep -top brd_formal_ingest_order
base: chformal -assert -remove c:*lemma*

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

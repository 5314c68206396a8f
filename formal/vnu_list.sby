[tasks]
check
cover

[options]
check: mode prove
check: depth 16
cover: mode cover
cover: depth 16

[engines]
check: smtbmc yices
cover: smtbmc yices

[script]
read_slang -f formal/formal.f formal/brd_formal_vnu_list.sv --top brd_formal_vnu_list
prep -top brd_formal_vnu_list

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

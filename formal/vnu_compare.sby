[tasks]
pipe
transitive
cover

[options]
pipe: mode prove
pipe: depth 2
transitive: mode prove
cover: mode cover
cover: depth 4

[engines]
pipe: smtbmc yices
transitive: abc pdr
cover: smtbmc yices

[script]
pipe: read_slang -D BRD_FORMAL_VNU_COMPARE -D BRD_FORMAL_VNU_PIPE -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
transitive: read_slang -D BRD_FORMAL_VNU_COMPARE -D BRD_FORMAL_VNU_TRANSITIVE -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
cover: read_slang -D BRD_FORMAL_VNU_COMPARE -D BRD_FORMAL_VNU_PIPE -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
prep -top brd_formal_vnu_sort

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

[tasks]
base
check
cover

[options]
base: mode bmc
base: depth 4
check: mode prove
check: depth 2
cover: mode cover
cover: depth 4

[engines]
smtbmc yices

[script]
read_slang -D BRD_FORMAL_VNU_ORDER -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
# The rank adders are left to the vnu_rank and vnu_key lemmas
cutpoint brd_formal_vnu_sort/w:u_sort.rank
prep -top brd_formal_vnu_sort

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

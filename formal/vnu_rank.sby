[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f formal/formal.f formal/brd_formal_vnu_sort.sv --top brd_formal_vnu_sort
prep -top brd_formal_vnu_sort

[files]
rtl rtl
formal formal
dv/cfg/brd_code_z4_c4_pkg.sv dv/cfg/brd_code_z4_c4_pkg.sv

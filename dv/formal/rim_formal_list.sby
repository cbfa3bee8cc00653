[tasks]
nodes4

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
nodes4: read_slang --top rim_formal_list -G NumNodes=4 -G NumLists=2 rim_list.sv rim_formal_list.sv
prep -top rim_formal_list
memory_map
opt_clean

[files]
../../rtl/common/rim_list.sv
rim_formal_list.sv

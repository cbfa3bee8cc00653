[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang --top rim_formal_fifo -G Depth=3 rim_fifo.sv rim_formal_fifo.sv
depth4: read_slang --top rim_formal_fifo -G Depth=4 rim_fifo.sv rim_formal_fifo.sv
prep -top rim_formal_fifo

[files]
../../rtl/common/rim_fifo.sv
rim_formal_fifo.sv

[tasks]
depth2
depth4
depth8

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang --top rim_formal_lbuf_queue -G Depth=2 rim_lbuf_queue.sv rim_formal_lbuf_queue.sv
depth4: read_slang --top rim_formal_lbuf_queue -G Depth=4 rim_lbuf_queue.sv rim_formal_lbuf_queue.sv
depth8: read_slang --top rim_formal_lbuf_queue -G Depth=8 rim_lbuf_queue.sv rim_formal_lbuf_queue.sv
prep -top rim_formal_lbuf_queue

[files]
../../rtl/lbuf/rim_lbuf_queue.sv
rim_formal_lbuf_queue.sv

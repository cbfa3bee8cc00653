[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang --top rim_formal_order rim_cfg_pkg.sv rim_pkg.sv rim_arb_prio.sv rim_arb_rr.sv rim_order_pkg.sv rim_order_pick2.sv rim_order_streams.sv rim_order_trackers.sv rim_order_bursts.sv rim_order.sv rim_formal_order.sv
prep -top rim_formal_order
# Map the memories to flops. The SMT back end takes a memory as one cell, and
# the address of one read port of a tracker attribute memory depends on the
# data of another, which it reports as a logic loop.
memory_map

[files]
cfg/trackers4/rim_cfg_pkg.sv
../../rtl/common/rim_pkg.sv
../../rtl/common/rim_arb_prio.sv
../../rtl/common/rim_arb_rr.sv
../../rtl/order/rim_order_pkg.sv
../../rtl/order/rim_order_pick2.sv
../../rtl/order/rim_order_streams.sv
../../rtl/order/rim_order_trackers.sv
../../rtl/order/rim_order_bursts.sv
../../rtl/order/rim_order.sv
rim_formal_order.sv

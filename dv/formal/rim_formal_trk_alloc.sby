[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top rim_formal_trk_alloc rim_cfg_pkg.sv rim_pkg.sv rim_trk_pkg.sv rim_trk_fsm_pkg.sv rim_arb_rr.sv rim_arb_prio.sv rim_trk_alloc.sv rim_formal_trk_alloc.sv
prep -top rim_formal_trk_alloc

[files]
cfg/trackers4/rim_cfg_pkg.sv
../../rtl/common/rim_pkg.sv
../../rtl/common/rim_arb_rr.sv
../../rtl/common/rim_arb_prio.sv
../../rtl/trk/rim_trk_pkg.sv
../../rtl/trk/rim_trk_fsm_pkg.sv
../../rtl/trk/rim_trk_alloc.sv
rim_formal_trk_alloc.sv

rtl/trk/rim_trk_pkg.sv
rtl/trk/rim_trk_fsm_pkg.sv
rtl/trk/rim_trk_alloc.sv
rtl/trk/rim_trk_group.sv
rtl/trk/rim_trk_array.sv
rtl/trk/rim_trk_rsp.sv
rtl/trk/rim_trk_select.sv
rtl/trk/rim_trk.sv

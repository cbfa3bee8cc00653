rtl/common/rim_secded_pkg.sv
rtl/common/rim_secded_enc.sv
rtl/common/rim_secded_dec.sv
rtl/common/rim_fifo.sv
rtl/common/rim_arb_rr.sv
rtl/common/rim_arb_prio.sv
rtl/common/rim_reset_sync.sv
rtl/common/rim_reset_stage.sv
rtl/common/rim_ram_1r1w.sv

rtl/common/rim_secded_enc_checker.sv
rtl/common/rim_secded_dec_checker.sv
rtl/common/rim_fifo_checker.sv
rtl/common/rim_arb_rr_checker.sv
rtl/common/rim_arb_prio_checker.sv
rtl/common/rim_reset_sync_checker.sv
rtl/common/rim_reset_stage_checker.sv
rtl/common/rim_ram_1r1w_checker.sv

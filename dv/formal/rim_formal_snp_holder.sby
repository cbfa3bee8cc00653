[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top rim_formal_snp_holder rim_cfg_pkg.sv rim_pkg.sv rim_fifo.sv rim_snp.sv rim_formal_snp_holder.sv
prep -top rim_formal_snp_holder

[files]
cfg/trackers4/rim_cfg_pkg.sv
../../rtl/common/rim_pkg.sv
../../rtl/common/rim_fifo.sv
../../rtl/snp/rim_snp.sv
rim_formal_snp_holder.sv

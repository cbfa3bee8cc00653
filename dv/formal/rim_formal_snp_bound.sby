[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top rim_formal_snp_bound rim_cfg_pkg.sv rim_pkg.sv rim_fifo.sv rim_snp.sv rim_formal_snp_bound.sv
prep -top rim_formal_snp_bound

[files]
cfg/trackers4/rim_cfg_pkg.sv
../../rtl/common/rim_pkg.sv
../../rtl/common/rim_fifo.sv
../../rtl/snp/rim_snp.sv
rim_formal_snp_bound.sv

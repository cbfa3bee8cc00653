rtl/cfg/reduced/rim_cfg_pkg.sv
rtl/common/rim_pkg.sv
-f rtl/common/rim_common.f
-f rtl/axi_in/rim_axi_in.f
-f rtl/trk/rim_trk.f
-f rtl/snp/rim_snp.f
-f rtl/lbuf/rim_lbuf.f
-f rtl/order/rim_order.f
-f rtl/req/rim_req.f
-f rtl/rd/rim_rd.f
-f rtl/atom/rim_atom.f
-f rtl/link/rim_link.f
-f rtl/ras/rim_ras.f
rtl/top/rim_top.sv

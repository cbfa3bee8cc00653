rtl/link/rim_link_pkg.sv
rtl/link/rim_link_credit_out.sv
rtl/link/rim_link_tx.sv
rtl/link/rim_link_rx.sv
rtl/link/rim_link.sv

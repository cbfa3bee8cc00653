rtl/link/rim_link_checker.sv
rtl/link/rim_link_credit_out_checker.sv

rtl/req/rim_req_pkg.sv
rtl/req/rim_req_lowest_two.sv
rtl/req/rim_req_pick.sv
rtl/req/rim_req_retry_list.sv
rtl/req/rim_req.sv

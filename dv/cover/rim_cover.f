dv/cover/rim_trk_cover.sv
dv/cover/rim_req_cover.sv
dv/cover/rim_link_cover.sv
dv/cover/rim_top_cover.sv
dv/cover/rim_ras_cover.sv

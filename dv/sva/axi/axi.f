dv/sva/axi/amp_axi4_mgr_chk.sv
dv/sva/axi/amp_axil_sub_chk.sv
dv/sva/axi/amp_top_bind.sv

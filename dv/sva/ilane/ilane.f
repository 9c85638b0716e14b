dv/sva/ilane/amp_ilane_chk.sv
dv/sva/ilane/amp_ilane_ctx_chk.sv
dv/sva/ilane/amp_ilane_bind.sv
dv/sva/ilane/amp_ilane_ctx_bind.sv
dv/sva/ilane/amp_ilane_bitrd_chk.sv
dv/sva/ilane/amp_ilane_bitrd_bind.sv
dv/sva/ilane/amp_ilane_dhdr_chk.sv
dv/sva/ilane/amp_ilane_dhdr_bind.sv
dv/sva/ilane/amp_ilane_cov.sv
dv/sva/ilane/amp_ilane_cov_bind.sv
dv/sva/ilane/amp_ilane_lz4_chk.sv
dv/sva/ilane/amp_ilane_lz4_bind.sv
dv/sva/ilane/amp_ilane_build_chk.sv
dv/sva/ilane/amp_ilane_build_bind.sv

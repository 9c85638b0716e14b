dv/sva/ilane/amp_ilane_hload_chk.sv
dv/sva/ilane/amp_ilane_hload_bind.sv

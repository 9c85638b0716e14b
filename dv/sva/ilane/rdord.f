dv/sva/ilane/amp_ilane_rdord_chk.sv
dv/sva/ilane/amp_ilane_rdord_bind.sv

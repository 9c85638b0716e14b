dv/sva/mlane/amp_mlane_chk.sv
dv/sva/mlane/amp_mlane_asm_chk.sv
dv/sva/mlane/amp_mlane_hash_chk.sv
dv/sva/mlane/amp_mlane_htab_chk.sv
dv/sva/mlane/amp_mlane_sel_chk.sv
dv/sva/mlane/amp_mlane_tokout_chk.sv
dv/sva/mlane/amp_mlane_best_chk.sv
dv/sva/mlane/amp_mlane_bind.sv

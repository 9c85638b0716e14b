rtl/mlane/amp_mlane_ctrl.sv
rtl/mlane/amp_mlane_asm.sv
rtl/mlane/amp_mlane_hash.sv
rtl/mlane/amp_mlane_htab.sv
rtl/mlane/amp_mlane_cmp.sv
rtl/mlane/amp_mlane_chain.sv
rtl/mlane/amp_mlane_hist.sv
rtl/mlane/amp_mlane_dbg.sv
rtl/mlane/amp_mlane_sel.sv
rtl/mlane/amp_mlane_tokout.sv
rtl/mlane/amp_mlane.sv

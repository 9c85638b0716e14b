dv/sva/dbg/amp_dbg_rd_chk.sv
dv/sva/dbg/amp_dbg_halt_chk.sv
dv/sva/dbg/amp_dbg_top_chk.sv
dv/sva/dbg/amp_dbg_bind.sv
dv/sva/dbg/amp_dbg_cov.sv
dv/sva/dbg/amp_dbg_cov_bind.sv

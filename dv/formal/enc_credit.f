amp_pkg.sv
amp_htb_if.sv
amp_dbgrd_if.sv
amp_fifo_sync.sv
amp_ram_1r1w.sv
amp_enc_tbl.sv
amp_fv_enc_credit.sv

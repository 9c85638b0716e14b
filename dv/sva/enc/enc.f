dv/sva/enc/amp_enc_chk.sv
dv/sva/enc/amp_enc_bind.sv

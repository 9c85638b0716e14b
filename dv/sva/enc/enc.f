dv/sva/enc/amp_enc_chk.sv
dv/sva/enc/amp_enc_htb_chk.sv
dv/sva/enc/amp_enc_bind.sv
dv/sva/enc/amp_enc_htb_bind.sv
dv/sva/enc/amp_enc_cov.sv
dv/sva/enc/amp_enc_cov_bind.sv

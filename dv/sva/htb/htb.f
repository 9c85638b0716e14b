dv/sva/htb/amp_htb_chk.sv
dv/sva/htb/amp_htb_bind.sv

dv/sva/htb/amp_htb_chk.sv
dv/sva/htb/amp_htb_pq_chk.sv
dv/sva/htb/amp_htb_cost_chk.sv
dv/sva/htb/amp_htb_bind.sv
dv/sva/htb/amp_htb_pq_bind.sv
dv/sva/htb/amp_htb_cost_bind.sv

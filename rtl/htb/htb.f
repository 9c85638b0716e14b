rtl/htb/amp_htb_sort4.sv
rtl/htb/amp_htb_pq.sv
rtl/htb/amp_htb_blc.sv
rtl/htb/amp_htb_rank.sv
rtl/htb/amp_htb_front.sv
rtl/htb/amp_htb_scan.sv
rtl/htb/amp_htb_cscan.sv
rtl/htb/amp_htb_rle.sv
rtl/htb/amp_htb_cl.sv
rtl/htb/amp_htb_hdr.sv
rtl/htb/amp_htb_cost.sv
rtl/htb/amp_htb_back.sv
rtl/htb/amp_htb.sv

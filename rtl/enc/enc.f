rtl/enc/amp_enc_code.sv
rtl/enc/amp_enc_ctrl.sv
rtl/enc/amp_enc_pack.sv
rtl/enc/amp_enc_acc.sv
rtl/enc/amp_enc_sts.sv
rtl/enc/amp_enc_tbl.sv
rtl/enc/amp_enc_cnt.sv
rtl/enc/amp_enc_halt.sv
rtl/enc/amp_enc.sv

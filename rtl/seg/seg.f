rtl/seg/amp_seg_pkg.sv
rtl/seg/amp_seg_cks_fin.sv
rtl/seg/amp_seg_cks.sv
rtl/seg/amp_seg_comb.sv
rtl/seg/amp_seg_pack.sv
rtl/seg/amp_seg_pbuf_rd.sv
rtl/seg/amp_seg_pbuf.sv
rtl/seg/amp_seg_feeder.sv
rtl/seg/amp_seg_lane.sv
rtl/seg/amp_seg_split.sv
rtl/seg/amp_seg_sched.sv
rtl/seg/amp_seg_place_rule.sv
rtl/seg/amp_seg_hold.sv
rtl/seg/amp_seg_comp.sv
rtl/seg/amp_seg_place_ch.sv
rtl/seg/amp_seg_place.sv
rtl/seg/amp_seg.sv

rtl/seg/amp_seg_pkg.sv
rtl/seg/amp_seg_cks_fin.sv
rtl/seg/amp_seg_cks.sv
rtl/seg/amp_seg_feeder.sv
rtl/seg/amp_seg_lane.sv
rtl/seg/amp_seg_sched.sv
rtl/seg/amp_seg.sv

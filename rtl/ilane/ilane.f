rtl/ilane/amp_ilane_pkg.sv
rtl/ilane/amp_ilane_inbuf.sv
rtl/ilane/amp_ilane_bitrd.sv
rtl/ilane/amp_ilane_lut.sv
rtl/ilane/amp_ilane_build.sv
rtl/ilane/amp_ilane_frame.sv
rtl/ilane/amp_ilane_dhdr.sv
rtl/ilane/amp_ilane_loop.sv
rtl/ilane/amp_ilane_l2rank.sv
rtl/ilane/amp_ilane_dsav.sv
rtl/ilane/amp_ilane_dec.sv
rtl/ilane/amp_ilane_lz4.sv
rtl/ilane/amp_ilane_copy.sv
rtl/ilane/amp_ilane_out.sv
rtl/ilane/amp_ilane_ckcomb.sv
rtl/ilane/amp_ilane_adler.sv
rtl/ilane/amp_ilane_ctx.sv
rtl/ilane/amp_ilane_dbgrd.sv
rtl/ilane/amp_ilane.sv

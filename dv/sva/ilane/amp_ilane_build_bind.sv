// amp_ilane_build_bind: binds the code-length read checker into every amp_ilane_build
// (compilation-unit scope; compile after the checker).
bind amp_ilane_build amp_ilane_build_chk u_amp_ilane_build_chk (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .len_re_i (len_re_i),
  .req_fix_i(req_fix_i),
  .req_dyn_i(req_dyn_i),
  .idle_o   (idle_o)
);

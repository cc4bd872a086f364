// Transform engine checker binds
bind xt_fft xt_fft_sva u_sva (
    .*,
    .entry_select(inj_select_reg),
    .entry_busy({
      g_stage[7].g_later.com_valid,
      g_stage[6].g_later.com_valid,
      g_stage[5].g_later.com_valid,
      g_stage[4].g_later.com_valid,
      g_stage[3].g_later.com_valid,
      g_stage[2].g_later.com_valid,
      1'b0
    })
);

bind xt_fft_butterfly xt_fft_butterfly_sva #(.STAGE(STAGE)) u_sva (.*);

bind xt_fft_output xt_fft_output_sva u_sva (.*);

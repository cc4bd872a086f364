// Engine input merge checker binding
bind xt_frame_mux xt_frame_mux_sva u_sva (.*);

// Progress checker binding
// Source 0 is the wipe itself, its output ahead of the excision window and its own flush
bind xt_top xt_progress_sva u_progress_sva (
    .flush({flush[2:1], wipe_flush}),
    .fr_valid({fr_valid[2:1], wipe_fr_valid}),
    .fr_first({fr_first[2:1], wipe_fr_first}),
    .fr_last ({fr_last[2:1], wipe_fr_last}),
    .*
);

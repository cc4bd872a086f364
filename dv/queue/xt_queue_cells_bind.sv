// Sequencer event monitor binding
bind xt_seq xt_queue_cells_mon u_queue_mon (.*);

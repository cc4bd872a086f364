// Shared memory checker binding
bind xt_mem xt_mem_sva u_sva (.*);

// Jump engine checker binding
bind xt_codegen_jump xt_codegen_jump_sva u_sva (.*);

// Binds the servo front checkers into the units of the front testbench
bind rft_srv_cond rft_chk_srv_cond u_chk_srv_cond (.*);
bind rft_srv_pulse rft_chk_srv_pulse u_chk_srv_pulse (.*);
bind rft_srv_div rft_chk_srv_div u_chk_srv_div (.*);
bind rft_srv_pos rft_chk_srv_pos u_chk_srv_pos (.*);

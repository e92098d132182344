// Binds the servo frame and LPOS checkers into the units of the bench
bind rft_srv_frame rft_chk_srv_frame u_chk_srv_frame (.*);
bind rft_srv_lpos rft_chk_srv_lpos u_chk_srv_lpos (.*);

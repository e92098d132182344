// Binds the front-end checkers into every rft_fe
bind rft_fe rft_chk_fe #(.TRACKS_PER_LANE(TRACKS_PER_LANE)) u_chk_fe (.*);
bind rft_fe rft_chk_slot #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_slot_fe (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fe_valid),
    .track(fe_track)
);

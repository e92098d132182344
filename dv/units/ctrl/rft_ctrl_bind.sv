// Binds the APB completer checker into rft_ctrl
bind rft_ctrl rft_chk_ctrl #(
    .NUM_LANES(NUM_LANES),
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_ctrl (.*);

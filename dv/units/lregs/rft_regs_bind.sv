// Binds the register port and lane register checkers
bind rft_ctrl rft_chk_ctrl #(
    .NUM_LANES(NUM_LANES),
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_ctrl (.*);
bind rft_lregs rft_chk_lregs #(.TRACKS_PER_LANE(TRACKS_PER_LANE)) u_chk_lregs (.*);

// Binds the gain checkers into every rft_agc
bind rft_agc rft_chk_agc #(.TRACKS_PER_LANE(TRACKS_PER_LANE)) u_chk_agc (.*);
bind rft_agc rft_chk_slot #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_slot_agc (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(agc_valid),
    .track(agc_track)
);

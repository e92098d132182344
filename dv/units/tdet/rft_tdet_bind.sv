// Binds the tentative detector checkers into every rft_tdet
bind rft_tdet rft_chk_tdet #(.TRACKS_PER_LANE(TRACKS_PER_LANE)) u_chk_tdet (.*);
bind rft_tdet rft_chk_slot #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_slot_tdet (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tdet_valid),
    .track(tdet_track)
);

// Binds the equalizer checker into every rft_eq
bind rft_eq rft_chk_eq #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE),
    .FIR_TAPS(FIR_TAPS)
) u_chk_eq (.*);

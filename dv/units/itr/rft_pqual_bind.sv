// Binds the preamble qualifier checker into every rft_pqual
bind rft_pqual rft_chk_pqual #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_pqual (
    .clk(clk),
    .rst_n(rst_n),
    .itr_valid(itr_valid),
    .itr_track(itr_track),
    .itr_flags(itr_flags),
    .pqual_search(pqual_search),
    .pqual_acq(pqual_acq),
    .pqual_lock(pqual_lock),
    .pqual_gain_load(pqual_gain_load),
    .pqual_gerr_valid(pqual_gerr_valid),
    .pqual_gerr_track(pqual_gerr_track),
    .pqual_terr_valid(pqual_terr_valid),
    .pqual_terr_track(pqual_terr_track),
    .pqual_step_valid(pqual_step_valid),
    .pqual_pre_mark(pqual_pre_mark),
    .pqual_miss(pqual_miss),
    .pqual_tone_miss(pqual_tone_miss)
);

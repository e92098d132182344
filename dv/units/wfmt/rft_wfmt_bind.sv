// Binds the write formatter checker into every rft_wfmt
bind rft_wfmt rft_chk_wfmt #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_wfmt (
    .clk(clk),
    .rst_n(rst_n),
    .wr_tvalid(wr_tvalid),
    .wr_tready(wr_tready),
    .wr_tlast(wr_tlast),
    .lregs_trk_ctrl(lregs_trk_ctrl),
    .wb_strobe(wb_strobe),
    .wb_track(wb_track),
    .wb_nrz(wb_nrz),
    .wb_precomp(wb_precomp),
    .wb_gate(wb_gate),
    .wfmt_event(wfmt_event),
    .wfmt_event_track(wfmt_event_track),
    .wfmt_fill_h(wfmt_fill_h)
);

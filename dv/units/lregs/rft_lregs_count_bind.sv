// Binds the counter ring checker into every rft_lregs_count
bind rft_lregs_count rft_chk_lregs_count #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_lregs_count (
    .clk(clk),
    .rst_n(rst_n),
    .cnt_event(cnt_event),
    .cnt_slot_q(cnt_slot_q),
    .cnt_pend_q(cnt_pend_q),
    .cnt_ring_q(cnt_ring_q),
    .cnt_rd_req(cnt_rd_req),
    .cnt_rd_track(cnt_rd_track),
    .cnt_rd_code(cnt_rd_code),
    .cnt_rd_valid_q(cnt_rd_valid_q),
    .cnt_rd_ack(cnt_rd_ack),
    .cnt_rdata(cnt_rdata),
    .cnt_clear(cnt_clear),
    .cnt_clear_track(cnt_clear_track),
    .cnt_clear_code(cnt_clear_code),
    .cnt_clr_valid_q(cnt_clr_valid_q)
);

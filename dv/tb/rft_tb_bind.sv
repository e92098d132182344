// Checkers bound into the design

// slot and track rule on every slot-locked word
bind rft_fe rft_chk_slot #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_slot_fe (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fe_valid),
    .track(fe_track)
);

bind rft_agc rft_chk_slot #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_slot_agc (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(agc_valid),
    .track(agc_track)
);

bind rft_itr rft_chk_slot #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_slot_itr (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(itr_valid),
    .track(itr_track)
);

bind rft_eq rft_chk_slot #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_slot_eq (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(eq_valid),
    .track(eq_track)
);

bind rft_tdet rft_chk_slot #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_slot_tdet (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tdet_valid),
    .track(tdet_track)
);

bind rft_sova_bmu rft_chk_slot #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_slot_bmu (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(bmu_valid),
    .track(bmu_track)
);

bind rft_sova rft_chk_slot #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_slot_sova (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sova_valid),
    .track(sova_track)
);

bind rft_frm rft_chk_slot #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_slot_frm (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(frm_valid),
    .track(frm_track)
);

// unit checkers, connected by name inside their unit
bind rft_ctrl rft_chk_ctrl #(
    .NUM_LANES(NUM_LANES),
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_ctrl (.*);
bind rft_lregs rft_chk_lregs #(.TRACKS_PER_LANE(TRACKS_PER_LANE)) u_chk_lregs (.*);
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
bind rft_fe rft_chk_fe #(.TRACKS_PER_LANE(TRACKS_PER_LANE)) u_chk_fe (.*);
bind rft_agc rft_chk_agc #(.TRACKS_PER_LANE(TRACKS_PER_LANE)) u_chk_agc (.*);
bind rft_tdet rft_chk_tdet #(.TRACKS_PER_LANE(TRACKS_PER_LANE)) u_chk_tdet (.*);
bind rft_eq rft_chk_eq #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE),
    .FIR_TAPS(FIR_TAPS)
) u_chk_eq (.*);

// top-level checkers
bind rft_lane rft_chk_top_dec #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_top_dec (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (lregs_enable),
    .itr_valid (u_itr.itr_valid),
    .itr_track (u_itr.itr_track),
    .eq_valid  (u_eq.eq_valid),
    .eq_track  (u_eq.eq_track),
    .eq_y      (u_eq.eq_y),
    .eq_flags  (u_eq.eq_flags),
    .sova_valid(u_sova.sova_valid),
    .sova_track(u_sova.sova_track),
    .sova_y    (u_sova.sova_y),
    .sova_flags(u_sova.sova_flags)
);

bind rft_out rft_chk_top_stream u_chk_top_stream (
    .row_idle (out_do_idle),
    .row_latch(out_do_latch),
    .seg_start(out_start),
    .*
);

// memory addresses stay inside each array
bind rft_ram_1r1w rft_chk_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .TILING_OK(TILING_OK)
) u_chk_ram (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

// statistics engine
bind rft_stat rft_chk_stat #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_stat (
    .clk             (clk),
    .rst_n           (rst_n),
    .eq_track        (eq_track),
    .frm_valid       (frm_valid),
    .frm_track       (frm_track),
    .frm_train       (frm_train),
    .frm_hold        (frm_hold),
    .stat_enable     (stat_enable),
    .stat_write_p5   (stat_write_p5),
    .stat_track_p5   (stat_track_p5),
    .stat_acc1       (stat_acc1),
    .stat_acc2       (stat_acc2),
    .stat_ps_we      (stat_ps_we),
    .stat_ps_track   (stat_ps_track),
    .lregs_ctx_reset (lregs_ctx_reset),
    .stat_tgt_en     (stat_tgt_en),
    .stat_mu_p2      (stat_mu_p2),
    .stat_mu         (stat_mu),
    .stat_k          (stat_k),
    .stat_target     (stat_target),
    .lregs_det_target(lregs_det_target),
    .stat_used       (stat_used),
    .stat_singular   (u_solve.stat_singular),
    .stat_ctx_en     (stat_ctx_en),
    .stat_pend_valid (stat_pend_valid),
    .stat_refresh    (stat_refresh),
    .turn_start      (u_solve.turn_start),
    .turn_track      (u_solve.turn_track),
    .job_start       (u_solve.job_start),
    .job_has_refresh (u_solve.job_has_refresh),
    .job_active      (u_solve.job_active)
);
// preamble qualifier
bind rft_pqual rft_chk_pqual #(.TRACKS_PER_LANE(TRACKS_PER_LANE)) u_chk_pqual (.*);

// servo demodulator
bind rft_srv_cond rft_chk_srv_cond u_chk_srv_cond (.*);
bind rft_srv_pulse rft_chk_srv_pulse u_chk_srv_pulse (.*);
bind rft_srv_div rft_chk_srv_div u_chk_srv_div (.*);
bind rft_srv_pos rft_chk_srv_pos u_chk_srv_pos (.*);
bind rft_srv_frame rft_chk_srv_frame u_chk_srv_frame (.*);
bind rft_srv_lpos rft_chk_srv_lpos u_chk_srv_lpos (.*);
bind rft_srv_out rft_chk_srv_out u_chk_srv_out (.*);
bind rft_srv_regs rft_chk_srv_regs u_chk_srv_regs (.*);

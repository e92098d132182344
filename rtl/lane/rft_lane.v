// One detector lane shared by TRACKS_PER_LANE tracks in a four-cycle frame
module rft_lane #(
    parameter integer TRACKS_PER_LANE = 4,
    parameter integer FIR_TAPS = 10
) (
    clk,
    rst_n,
    adc_sample,
    adc_frame,
    afe_valid,
    afe_track,
    afe_vga,
    afe_offset,
    wr_tdata,
    wr_tvalid,
    wr_tready,
    wr_tlast,
    wb_strobe,
    wb_track,
    wb_nrz,
    wb_precomp,
    wb_gate,
    ppp_cfg,
    ppp_event_list,
    lreg_req,
    lreg_write,
    lreg_track,
    lreg_addr,
    lreg_wdata,
    lreg_ack,
    lreg_rdata,
    lreg_err,
    lreg_irq,
    seg_rd_req,
    seg_rd_track,
    seg_rd_beat,
    seg_rd_data,
    seg_pop,
    seg_pop_track,
    seg_count,
    seg_head_row,
    seg_head_meta,
    frm_pos,
    frm_pos_found,
    frm_active,
    lregs_enable,
    out_event,
    out_event_track
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;
  localparam integer BYTE_W = 8;
  localparam integer SEG_META_W = 9;
  localparam [EVT_W-1:0] PPP_PARITY_MASK = 1 << EVT_PARITY_FAIL;

  input wire clk;
  input wire rst_n;

  // ADC samples
  input wire [ADC_W-1:0] adc_sample;
  input wire adc_frame;

  // AFE control bus
  output wire afe_valid;
  output wire [SLOT_W-1:0] afe_track;
  output wire [VGA_W-1:0] afe_vga;
  output wire [OFS_W-1:0] afe_offset;

  // write data per track
  input wire [TPL*BYTE_W-1:0] wr_tdata;
  input wire [TPL-1:0] wr_tvalid;
  output wire [TPL-1:0] wr_tready;
  input wire [TPL-1:0] wr_tlast;

  // writer bus
  output wire wb_strobe;
  output wire [SLOT_W-1:0] wb_track;
  output wire wb_nrz;
  output wire [PRECOMP_W-1:0] wb_precomp;
  output wire [TPL-1:0] wb_gate;

  // global post-processor registers
  input wire [REG_W-1:0] ppp_cfg;
  input wire [NUM_PPP_EVENTS*REG_W-1:0] ppp_event_list;

  // lane register bus
  input wire lreg_req;
  input wire lreg_write;
  input wire [SLOT_W-1:0] lreg_track;
  input wire [REG_OFS_W-1:0] lreg_addr;
  input wire [REG_W-1:0] lreg_wdata;
  output wire lreg_ack;
  output wire [REG_W-1:0] lreg_rdata;
  output wire lreg_err;
  output wire lreg_irq;

  // segment read side, served to the output scheduler
  input wire seg_rd_req;
  input wire [SLOT_W-1:0] seg_rd_track;
  input wire [BEAT_W-1:0] seg_rd_beat;
  output wire [AXIS_W-1:0] seg_rd_data;
  input wire seg_pop;
  input wire [SLOT_W-1:0] seg_pop_track;
  output wire [TPL*SEG_SLOT_W-1:0] seg_count;
  output wire [TPL*ROW_W-1:0] seg_head_row;
  output wire [TPL*SEG_META_W-1:0] seg_head_meta;
  output wire [TPL*POS_W-1:0] frm_pos;
  output wire [TPL-1:0] frm_pos_found;
  output wire [TPL-1:0] frm_active;
  output wire [TPL-1:0] lregs_enable;

  // output scheduler events for the track counters
  input wire [EVT_W-1:0] out_event;
  input wire [SLOT_W-1:0] out_event_track;

  // per-track register images
  wire [   TPL*REG_W-1:0] lregs_trk_ctrl;
  wire [   TPL*REG_W-1:0] lregs_bit_period;
  wire [   TPL*REG_W-1:0] lregs_start_phase;
  wire [   TPL*REG_W-1:0] lregs_fe_dc;
  wire [   TPL*REG_W-1:0] lregs_fe_asym;
  wire [   TPL*REG_W-1:0] lregs_fe_ta;
  wire [   TPL*REG_W-1:0] lregs_fe_dropout;
  wire [   TPL*REG_W-1:0] lregs_agc_cfg;
  wire [   TPL*REG_W-1:0] lregs_agc_loop;
  wire [   TPL*REG_W-1:0] lregs_itr_loop;
  wire [   TPL*REG_W-1:0] lregs_itr_slip;
  wire [   TPL*REG_W-1:0] lregs_eq_cfg;
  wire [   TPL*REG_W-1:0] lregs_det_cfg;
  wire [   TPL*REG_W-1:0] lregs_det_target;
  wire [   TPL*REG_W-1:0] lregs_sync_pattern;
  wire [   TPL*REG_W-1:0] lregs_sync_cfg;
  wire [   TPL*REG_W-1:0] lregs_resync_pattern;
  wire [   TPL*REG_W-1:0] lregs_resync_cfg;
  wire [   TPL*REG_W-1:0] lregs_sector_cfg;
  wire [   TPL*REG_W-1:0] lregs_sector_cfg2;
  wire [   TPL*REG_W-1:0] lregs_stat_cfg;
  wire [   TPL*REG_W-1:0] lregs_pre_cfg;
  wire [   TPL*REG_W-1:0] lregs_pre_search;
  wire [   TPL*REG_W-1:0] lregs_wr_cfg;
  wire [   TPL*REG_W-1:0] lregs_wr_period;

  // per-track command pulses
  wire [         TPL-1:0] lregs_phase_load;
  wire [         TPL-1:0] lregs_phase_step_valid;
  wire [      TPL*16-1:0] lregs_phase_step;
  wire [         TPL-1:0] lregs_sector_arm;
  wire [         TPL-1:0] lregs_ctx_reset;

  // per-track target {T2, T1, T0}
  wire [   TPL*REG_W-1:0] stat_target;

  // events, status and loop state for the registers
  wire [       EVT_W-1:0] ppp_event;
  wire [      SLOT_W-1:0] ppp_event_track;
  wire [       EVT_W-1:0] stat_event;
  wire [      SLOT_W-1:0] stat_event_track;
  wire [       EVT_W-1:0] wfmt_event;
  wire [      SLOT_W-1:0] wfmt_event_track;
  wire [         TPL-1:0] pqual_acq;
  wire [         TPL-1:0] pqual_lock;
  wire [         TPL-1:0] pqual_miss;
  wire [         TPL-1:0] pqual_tone_miss;
  wire [TPL*PERIOD_W-1:0] itr_freq_state;
  wire [   TPL*REG_W-1:0] agc_gain_state;

  // statistics engine writes and read-back of the parameter store
  localparam integer STAT_CTX_W = 4;
  localparam integer STAT_WEIGHT_W = WMANT_W + WSHIFT_W;
  wire                     stat_ps_we;
  wire [       SLOT_W-1:0] stat_ps_track;
  wire [   STAT_CTX_W-1:0] stat_ps_ctx;
  wire [       PRED_W-1:0] stat_ps_p1;
  wire [       PRED_W-1:0] stat_ps_p2;
  wire [        ADD_W-1:0] stat_ps_add;
  wire [STAT_WEIGHT_W-1:0] stat_ps_weight;
  wire [         TB_W-1:0] stat_ps_tb0;
  wire [         TB_W-1:0] stat_ps_tb1;
  wire [   STAT_CTX_W-1:0] stat_rd_ctx;
  wire [       PRED_W-1:0] pstore_stat_p1;
  wire [       PRED_W-1:0] pstore_stat_p2;
  wire [        ADD_W-1:0] pstore_stat_add;
  wire [STAT_WEIGHT_W-1:0] pstore_stat_weight;
  wire [         TB_W-1:0] pstore_stat_tb0;
  wire [         TB_W-1:0] pstore_stat_tb1;
  // preamble qualifier words read by the gain loop
  wire [          TPL-1:0] pqual_search;
  wire [          TPL-1:0] pqual_gain_load;
  wire [  TPL*FGAIN_W-1:0] pqual_gain;
  wire                     pqual_gerr_valid;
  wire [       SLOT_W-1:0] pqual_gerr_track;
  wire [       GERR_W-1:0] pqual_gerr;

  // unit register bus
  wire                     lregs_ureg_req;
  wire                     lregs_ureg_write;
  wire [       SLOT_W-1:0] lregs_ureg_track;
  wire [    REG_OFS_W-1:0] lregs_ureg_addr;
  wire [        REG_W-1:0] lregs_ureg_wdata;
  wire                     eq_reg_ack;
  wire [        REG_W-1:0] eq_reg_rdata;
  wire                     sova_reg_ack;
  wire [        REG_W-1:0] sova_reg_rdata;

  // front end
  wire                     fe_valid;
  wire [       SLOT_W-1:0] fe_track;
  wire [          X_W-1:0] fe_sample;
  wire [       FLAG_W-1:0] fe_flags;
  wire [        OFS_W-1:0] fe_ofs_code;
  wire [        EVT_W-1:0] fe_event;
  wire [       SLOT_W-1:0] fe_event_track;
  wire [          TPL-1:0] fe_ta_active;
  wire [          TPL-1:0] fe_dropout_active;

  // gain
  wire                     agc_valid;
  wire [       SLOT_W-1:0] agc_track;
  wire [          X_W-1:0] agc_sample;
  wire [       FLAG_W-1:0] agc_flags;

  // preamble qualifier
  wire                     pqual_terr_valid;
  wire [       SLOT_W-1:0] pqual_terr_track;
  wire [       TERR_W-1:0] pqual_terr;
  wire                     pqual_terr_freeze;
  wire [          TPL-1:0] pqual_step_valid;
  wire [        ADJ_W-1:0] pqual_step;
  wire [          TPL-1:0] pqual_pre_mark;

  // timing recovery
  wire                     itr_valid;
  wire [       SLOT_W-1:0] itr_track;
  wire [          X_W-1:0] itr_sample;
  wire [       FLAG_W-1:0] itr_flags;
  wire [        EVT_W-1:0] itr_event;
  wire [       SLOT_W-1:0] itr_event_track;

  // equalizer
  wire                     eq_valid;
  wire [       SLOT_W-1:0] eq_track;
  wire [          Y_W-1:0] eq_y;
  wire [       FLAG_W-1:0] eq_flags;

  // tentative detector
  wire                     tdet_valid;
  wire [       SLOT_W-1:0] tdet_track;
  // The loops use y and s only; the decided bit is kept for the checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     tdet_bit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          Y_W-1:0] tdet_y;
  wire [     TDET_S_W-1:0] tdet_s;
  wire [       FLAG_W-1:0] tdet_flags;

  // detector
  wire                     sova_valid;
  wire [       SLOT_W-1:0] sova_track;
  wire                     sova_bit;
  wire [        REL_W-1:0] sova_rel;
  wire [          Y_W-1:0] sova_y;
  wire [       FLAG_W-1:0] sova_flags;

  // framing
  wire                     frm_valid;
  wire [       SLOT_W-1:0] frm_track;
  wire                     frm_bit;
  wire [        REL_W-1:0] frm_rel;
  wire [       FLAG_W-1:0] frm_flags;
  wire [       FLAG_W-1:0] frm_dec_flags;
  wire [     CW_BIT_W-1:0] frm_bitpos;
  wire [        ROW_W-1:0] frm_row;
  wire [              2:0] frm_seg_flags;
  wire [        PAR_W-1:0] frm_parity;
  wire [        EVT_W-1:0] frm_event;
  wire [       SLOT_W-1:0] frm_event_track;
  wire [        EVT_W-1:0] lregs_frm_event;
  wire [    TPL*REG_W-1:0] frm_status;

  // post-processor
  wire                     ppp_valid;
  wire [       SLOT_W-1:0] ppp_track;
  wire                     ppp_bit;
  wire [        REL_W-1:0] ppp_rel;
  wire [       FLAG_W-1:0] ppp_flags;
  wire [     CW_BIT_W-1:0] ppp_bitpos;
  wire [        ROW_W-1:0] ppp_row;
  wire [              2:0] ppp_seg_flags;
  wire [        PAR_W-1:0] ppp_parity;
  wire [          TPL-1:0] ppp_active;

  // training burst for the statistics engine
  wire                     frm_dec_valid;
  wire [          Y_W-1:0] frm_y;
  wire [          TPL-1:0] frm_in_sector;
  wire                     frm_train;
  wire                     frm_train_bit;
  wire                     frm_hold;

  rft_lregs #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE),
      .FIR_TAPS(FIR_TAPS)
  ) u_lregs (
      .clk(clk),
      .rst_n(rst_n),
      .lreg_req(lreg_req),
      .lreg_write(lreg_write),
      .lreg_track(lreg_track),
      .lreg_addr(lreg_addr),
      .lreg_wdata(lreg_wdata),
      .lreg_ack(lreg_ack),
      .lreg_rdata(lreg_rdata),
      .lreg_err(lreg_err),
      .lreg_irq(lreg_irq),
      .lregs_ureg_req(lregs_ureg_req),
      .lregs_ureg_write(lregs_ureg_write),
      .lregs_ureg_track(lregs_ureg_track),
      .lregs_ureg_addr(lregs_ureg_addr),
      .lregs_ureg_wdata(lregs_ureg_wdata),
      .eq_reg_ack(eq_reg_ack),
      .eq_reg_rdata(eq_reg_rdata),
      .sova_reg_ack(sova_reg_ack),
      .sova_reg_rdata(sova_reg_rdata),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_bit_period(lregs_bit_period),
      .lregs_start_phase(lregs_start_phase),
      .lregs_fe_dc(lregs_fe_dc),
      .lregs_fe_asym(lregs_fe_asym),
      .lregs_fe_ta(lregs_fe_ta),
      .lregs_fe_dropout(lregs_fe_dropout),
      .lregs_agc_cfg(lregs_agc_cfg),
      .lregs_agc_loop(lregs_agc_loop),
      .lregs_itr_loop(lregs_itr_loop),
      .lregs_itr_slip(lregs_itr_slip),
      .lregs_eq_cfg(lregs_eq_cfg),
      .lregs_det_cfg(lregs_det_cfg),
      .lregs_det_target(lregs_det_target),
      .lregs_sync_pattern(lregs_sync_pattern),
      .lregs_sync_cfg(lregs_sync_cfg),
      .lregs_resync_pattern(lregs_resync_pattern),
      .lregs_resync_cfg(lregs_resync_cfg),
      .lregs_sector_cfg(lregs_sector_cfg),
      .lregs_sector_cfg2(lregs_sector_cfg2),
      .lregs_stat_cfg(lregs_stat_cfg),
      .lregs_pre_cfg(lregs_pre_cfg),
      .lregs_pre_search(lregs_pre_search),
      .lregs_wr_cfg(lregs_wr_cfg),
      .lregs_wr_period(lregs_wr_period),
      .lregs_enable(lregs_enable),
      .lregs_phase_load(lregs_phase_load),
      .lregs_phase_step_valid(lregs_phase_step_valid),
      .lregs_phase_step(lregs_phase_step),
      .lregs_sector_arm(lregs_sector_arm),
      .lregs_ctx_reset(lregs_ctx_reset),
      .fe_event(fe_event),
      .fe_event_track(fe_event_track),
      .fe_ta_active(fe_ta_active),
      .fe_dropout_active(fe_dropout_active),
      .itr_event(itr_event),
      .itr_event_track(itr_event_track),
      .frm_event(lregs_frm_event),
      .frm_event_track(frm_event_track),
      .frm_status(frm_status),
      .out_event(out_event),
      .out_event_track(out_event_track),
      .ppp_event(ppp_event),
      .ppp_event_track(ppp_event_track),
      .stat_event(stat_event),
      .stat_event_track(stat_event_track),
      .wfmt_event(wfmt_event),
      .wfmt_event_track(wfmt_event_track),
      .pqual_acq(pqual_acq),
      .pqual_lock(pqual_lock),
      .pqual_tone_miss(pqual_tone_miss),
      .itr_freq_state(itr_freq_state),
      .agc_gain_state(agc_gain_state)
  );

  rft_stat #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .frm_valid(frm_dec_valid),
      .frm_track(frm_track),
      .frm_bit(frm_bit),
      .frm_y(frm_y),
      .frm_flags(frm_flags),
      .frm_train(frm_train),
      .frm_train_bit(frm_train_bit),
      .frm_hold(frm_hold),
      .eq_track(eq_track),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_det_target(lregs_det_target),
      .lregs_stat_cfg(lregs_stat_cfg),
      .lregs_ctx_reset(lregs_ctx_reset),
      .pstore_stat_p1(pstore_stat_p1),
      .pstore_stat_p2(pstore_stat_p2),
      .pstore_stat_add(pstore_stat_add),
      .pstore_stat_weight(pstore_stat_weight),
      .pstore_stat_tb0(pstore_stat_tb0),
      .pstore_stat_tb1(pstore_stat_tb1),
      .stat_rd_ctx(stat_rd_ctx),
      .stat_target(stat_target),
      .stat_ps_we(stat_ps_we),
      .stat_ps_track(stat_ps_track),
      .stat_ps_ctx(stat_ps_ctx),
      .stat_ps_p1(stat_ps_p1),
      .stat_ps_p2(stat_ps_p2),
      .stat_ps_add(stat_ps_add),
      .stat_ps_weight(stat_ps_weight),
      .stat_ps_tb0(stat_ps_tb0),
      .stat_ps_tb1(stat_ps_tb1),
      .stat_event(stat_event),
      .stat_event_track(stat_event_track)
  );

  rft_wfmt #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_wfmt (
      .clk(clk),
      .rst_n(rst_n),
      .wr_tdata(wr_tdata),
      .wr_tvalid(wr_tvalid),
      .wr_tready(wr_tready),
      .wr_tlast(wr_tlast),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_sector_arm(lregs_sector_arm),
      .lregs_sync_pattern(lregs_sync_pattern),
      .lregs_sync_cfg(lregs_sync_cfg),
      .lregs_resync_pattern(lregs_resync_pattern),
      .lregs_resync_cfg(lregs_resync_cfg),
      .lregs_sector_cfg(lregs_sector_cfg),
      .lregs_wr_cfg(lregs_wr_cfg),
      .lregs_wr_period(lregs_wr_period),
      .wb_strobe(wb_strobe),
      .wb_track(wb_track),
      .wb_nrz(wb_nrz),
      .wb_precomp(wb_precomp),
      .wb_gate(wb_gate),
      .wfmt_event(wfmt_event),
      .wfmt_event_track(wfmt_event_track)
  );

  rft_fe #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_fe (
      .clk(clk),
      .rst_n(rst_n),
      .adc_sample(adc_sample),
      .adc_frame(adc_frame),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_fe_dc(lregs_fe_dc),
      .lregs_fe_asym(lregs_fe_asym),
      .lregs_fe_ta(lregs_fe_ta),
      .lregs_fe_dropout(lregs_fe_dropout),
      .lregs_agc_loop(lregs_agc_loop),
      .fe_valid(fe_valid),
      .fe_track(fe_track),
      .fe_sample(fe_sample),
      .fe_flags(fe_flags),
      .fe_ofs_code(fe_ofs_code),
      .fe_event(fe_event),
      .fe_event_track(fe_event_track),
      .fe_ta_active(fe_ta_active),
      .fe_dropout_active(fe_dropout_active)
  );

  rft_agc #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_agc (
      .clk(clk),
      .rst_n(rst_n),
      .fe_valid(fe_valid),
      .fe_track(fe_track),
      .fe_sample(fe_sample),
      .fe_flags(fe_flags),
      .fe_ofs_code(fe_ofs_code),
      .fe_event(fe_event),
      .fe_dropout_active(fe_dropout_active),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_agc_cfg(lregs_agc_cfg),
      .lregs_agc_loop(lregs_agc_loop),
      .tdet_valid(tdet_valid),
      .tdet_track(tdet_track),
      .tdet_y(tdet_y),
      .tdet_s(tdet_s),
      .tdet_flags(tdet_flags),
      .pqual_search(pqual_search),
      .pqual_acq(pqual_acq),
      .pqual_gain_load(pqual_gain_load),
      .pqual_gain(pqual_gain),
      .pqual_gerr_valid(pqual_gerr_valid),
      .pqual_gerr_track(pqual_gerr_track),
      .pqual_gerr(pqual_gerr),
      .agc_valid(agc_valid),
      .agc_track(agc_track),
      .agc_sample(agc_sample),
      .agc_flags(agc_flags),
      .agc_gain_state(agc_gain_state),
      .afe_valid(afe_valid),
      .afe_track(afe_track),
      .afe_vga(afe_vga),
      .afe_offset(afe_offset)
  );

  rft_itr #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_itr (
      .clk(clk),
      .rst_n(rst_n),
      .agc_valid(agc_valid),
      .agc_track(agc_track),
      .agc_sample(agc_sample),
      .agc_flags(agc_flags),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_bit_period(lregs_bit_period),
      .lregs_start_phase(lregs_start_phase),
      .lregs_itr_loop(lregs_itr_loop),
      .lregs_itr_slip(lregs_itr_slip),
      .lregs_phase_load(lregs_phase_load),
      .lregs_phase_step_valid(lregs_phase_step_valid),
      .lregs_phase_step(lregs_phase_step),
      .tdet_valid(tdet_valid),
      .tdet_track(tdet_track),
      .tdet_y(tdet_y),
      .tdet_s(tdet_s),
      .tdet_flags(tdet_flags),
      .pqual_search(pqual_search),
      .pqual_acq(pqual_acq),
      .pqual_terr_valid(pqual_terr_valid),
      .pqual_terr_track(pqual_terr_track),
      .pqual_terr(pqual_terr),
      .pqual_terr_freeze(pqual_terr_freeze),
      .pqual_step_valid(pqual_step_valid),
      .pqual_step(pqual_step),
      .pqual_pre_mark(pqual_pre_mark),
      .itr_valid(itr_valid),
      .itr_track(itr_track),
      .itr_sample(itr_sample),
      .itr_flags(itr_flags),
      .itr_event(itr_event),
      .itr_event_track(itr_event_track),
      .itr_freq_state(itr_freq_state)
  );

  rft_pqual #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_pqual (
      .clk(clk),
      .rst_n(rst_n),
      .itr_valid(itr_valid),
      .itr_track(itr_track),
      .itr_sample(itr_sample),
      .itr_flags(itr_flags),
      .itr_freq_state(itr_freq_state),
      .agc_gain_state(agc_gain_state),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_pre_cfg(lregs_pre_cfg),
      .lregs_pre_search(lregs_pre_search),
      .lregs_sector_arm(lregs_sector_arm),
      .pqual_search(pqual_search),
      .pqual_acq(pqual_acq),
      .pqual_lock(pqual_lock),
      .pqual_gain_load(pqual_gain_load),
      .pqual_gain(pqual_gain),
      .pqual_gerr_valid(pqual_gerr_valid),
      .pqual_gerr_track(pqual_gerr_track),
      .pqual_gerr(pqual_gerr),
      .pqual_terr_valid(pqual_terr_valid),
      .pqual_terr_track(pqual_terr_track),
      .pqual_terr(pqual_terr),
      .pqual_terr_freeze(pqual_terr_freeze),
      .pqual_step_valid(pqual_step_valid),
      .pqual_step(pqual_step),
      .pqual_pre_mark(pqual_pre_mark),
      .pqual_miss(pqual_miss),
      .pqual_tone_miss(pqual_tone_miss)
  );

  rft_eq #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE),
      .FIR_TAPS(FIR_TAPS)
  ) u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .itr_valid(itr_valid),
      .itr_track(itr_track),
      .itr_sample(itr_sample),
      .itr_flags(itr_flags),
      .tdet_valid(tdet_valid),
      .tdet_track(tdet_track),
      .tdet_y(tdet_y),
      .tdet_s(tdet_s),
      .tdet_flags(tdet_flags),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_eq_cfg(lregs_eq_cfg),
      .lregs_ureg_req(lregs_ureg_req),
      .lregs_ureg_write(lregs_ureg_write),
      .lregs_ureg_track(lregs_ureg_track),
      .lregs_ureg_addr(lregs_ureg_addr),
      .lregs_ureg_wdata(lregs_ureg_wdata),
      .eq_reg_ack(eq_reg_ack),
      .eq_reg_rdata(eq_reg_rdata),
      .eq_valid(eq_valid),
      .eq_track(eq_track),
      .eq_y(eq_y),
      .eq_flags(eq_flags)
  );

  rft_tdet #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_tdet (
      .clk(clk),
      .rst_n(rst_n),
      .eq_valid(eq_valid),
      .eq_track(eq_track),
      .eq_y(eq_y),
      .eq_flags(eq_flags),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .stat_target(stat_target),
      .tdet_valid(tdet_valid),
      .tdet_track(tdet_track),
      .tdet_bit(tdet_bit),
      .tdet_y(tdet_y),
      .tdet_s(tdet_s),
      .tdet_flags(tdet_flags)
  );

  rft_sova #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_sova (
      .clk(clk),
      .rst_n(rst_n),
      .eq_valid(eq_valid),
      .eq_track(eq_track),
      .eq_y(eq_y),
      .eq_flags(eq_flags),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_det_cfg(lregs_det_cfg),
      .lregs_det_target(stat_target),
      .lregs_ctx_reset(lregs_ctx_reset),
      .lregs_ureg_req(lregs_ureg_req),
      .lregs_ureg_write(lregs_ureg_write),
      .lregs_ureg_track(lregs_ureg_track),
      .lregs_ureg_addr(lregs_ureg_addr),
      .lregs_ureg_wdata(lregs_ureg_wdata),
      .sova_reg_ack(sova_reg_ack),
      .sova_reg_rdata(sova_reg_rdata),
      .stat_ps_we(stat_ps_we),
      .stat_ps_track(stat_ps_track),
      .stat_ps_ctx(stat_ps_ctx),
      .stat_ps_p1(stat_ps_p1),
      .stat_ps_p2(stat_ps_p2),
      .stat_ps_add(stat_ps_add),
      .stat_ps_weight(stat_ps_weight),
      .stat_ps_tb0(stat_ps_tb0),
      .stat_ps_tb1(stat_ps_tb1),
      .stat_rd_ctx(stat_rd_ctx),
      .pstore_stat_p1(pstore_stat_p1),
      .pstore_stat_p2(pstore_stat_p2),
      .pstore_stat_add(pstore_stat_add),
      .pstore_stat_weight(pstore_stat_weight),
      .pstore_stat_tb0(pstore_stat_tb0),
      .pstore_stat_tb1(pstore_stat_tb1),
      .sova_valid(sova_valid),
      .sova_track(sova_track),
      .sova_bit(sova_bit),
      .sova_rel(sova_rel),
      .sova_y(sova_y),
      .sova_flags(sova_flags)
  );

  rft_frm #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_frm (
      .clk(clk),
      .rst_n(rst_n),
      .sova_valid(sova_valid),
      .sova_track(sova_track),
      .sova_bit(sova_bit),
      .sova_rel(sova_rel),
      .sova_y(sova_y),
      .sova_flags(sova_flags),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_sync_pattern(lregs_sync_pattern),
      .lregs_sync_cfg(lregs_sync_cfg),
      .lregs_resync_pattern(lregs_resync_pattern),
      .lregs_resync_cfg(lregs_resync_cfg),
      .lregs_sector_cfg(lregs_sector_cfg),
      .lregs_sector_cfg2(lregs_sector_cfg2),
      .lregs_sector_arm(lregs_sector_arm),
      .lregs_pre_cfg(lregs_pre_cfg),
      .pqual_miss(pqual_miss),
      .frm_dec_valid(frm_dec_valid),
      .frm_y(frm_y),
      .frm_train(frm_train),
      .frm_train_bit(frm_train_bit),
      .frm_hold(frm_hold),
      .frm_valid(frm_valid),
      .frm_track(frm_track),
      .frm_bit(frm_bit),
      .frm_rel(frm_rel),
      .frm_flags(frm_flags),
      .frm_dec_flags(frm_dec_flags),
      .frm_bitpos(frm_bitpos),
      .frm_row(frm_row),
      .frm_seg_flags(frm_seg_flags),
      .frm_parity(frm_parity),
      .frm_pos(frm_pos),
      .frm_pos_found(frm_pos_found),
      .frm_active(frm_in_sector),
      .frm_event(frm_event),
      .frm_event_track(frm_event_track),
      .frm_status(frm_status)
  );

  // A held codeword keeps its track in the rows.
  assign frm_active = frm_in_sector | ppp_active;

  // With the post-processor on, it raises PARITY_FAIL after its own check.
  assign lregs_frm_event = ppp_cfg[F_PPP_ENABLE] ? frm_event & ~PPP_PARITY_MASK : frm_event;

  rft_ppp #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_ppp (
      .clk(clk),
      .rst_n(rst_n),
      .frm_dec_valid(frm_dec_valid),
      .frm_valid(frm_valid),
      .frm_track(frm_track),
      .frm_bit(frm_bit),
      .frm_y(frm_y),
      .frm_rel(frm_rel),
      .frm_flags(frm_flags),
      .frm_dec_flags(frm_dec_flags),
      .frm_bitpos(frm_bitpos),
      .frm_row(frm_row),
      .frm_seg_flags(frm_seg_flags),
      .frm_parity(frm_parity),
      .stat_target(stat_target),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .ppp_cfg(ppp_cfg),
      .ppp_event_list(ppp_event_list),
      .ppp_valid(ppp_valid),
      .ppp_track(ppp_track),
      .ppp_bit(ppp_bit),
      .ppp_rel(ppp_rel),
      .ppp_flags(ppp_flags),
      .ppp_bitpos(ppp_bitpos),
      .ppp_row(ppp_row),
      .ppp_seg_flags(ppp_seg_flags),
      .ppp_parity(ppp_parity),
      .ppp_active(ppp_active),
      .ppp_event(ppp_event),
      .ppp_event_track(ppp_event_track)
  );

  rft_segbuf #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_segbuf (
      .clk(clk),
      .rst_n(rst_n),
      .ppp_valid(ppp_valid),
      .ppp_track(ppp_track),
      .ppp_bit(ppp_bit),
      .ppp_rel(ppp_rel),
      .ppp_flags(ppp_flags),
      .ppp_bitpos(ppp_bitpos),
      .ppp_row(ppp_row),
      .ppp_seg_flags(ppp_seg_flags),
      .ppp_parity(ppp_parity),
      .seg_rd_req(seg_rd_req),
      .seg_rd_track(seg_rd_track),
      .seg_rd_beat(seg_rd_beat),
      .seg_rd_data(seg_rd_data),
      .seg_pop(seg_pop),
      .seg_pop_track(seg_pop_track),
      .seg_count(seg_count),
      .seg_head_row(seg_head_row),
      .seg_head_meta(seg_head_meta)
  );

endmodule

// Servo demodulator: conditioning, pulses and the shared divider, frame logic
// and LPOS framer, position records, the output FIFO and the servo registers.
// The slot-locked units are connected directly, because each one relies on
// the fixed distance in cycles between its own word and its neighbours'.
module rft_servo (
    clk,
    rst_n,
    servo_sample,
    servo_frame,
    sreg_req,
    sreg_write,
    sreg_head,
    sreg_addr,
    sreg_wdata,
    sreg_ack,
    sreg_rdata,
    sreg_err,
    srv_irq,
    m_servo_tdata,
    m_servo_tvalid,
    m_servo_tready,
    m_servo_tlast
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NH = SRV_HEADS;
  localparam integer REG_W = 32;
  localparam integer OFS_W = 12;
  localparam integer LPOS_REG_W = SRV_WORD_W + 2;
  localparam integer FRAC_NUM_W = SRV_Y_W;
  localparam integer FRAC_DEN_W = SRV_Y_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [SRV_ADC_W-1:0] servo_sample;
  input wire servo_frame;
  input wire sreg_req;
  input wire sreg_write;
  input wire [SRV_HEAD_W-1:0] sreg_head;
  input wire [OFS_W-1:0] sreg_addr;
  input wire [REG_W-1:0] sreg_wdata;
  output wire sreg_ack;
  output wire [REG_W-1:0] sreg_rdata;
  output wire sreg_err;
  output wire srv_irq;
  output wire [SRV_REC_W-1:0] m_servo_tdata;
  output wire m_servo_tvalid;
  input wire m_servo_tready;
  output wire m_servo_tlast;

  // configuration
  wire [                 NH-1:0] srv_enable;
  wire [                 NH-1:0] srv_reverse;
  wire [NH*SRV_PITCH_INIT_W-1:0] srv_pitch_init;
  wire [     NH*SRV_SHIFT_W-1:0] srv_thr_frac;
  wire [     NH*SRV_SHIFT_W-1:0] srv_amp_decay;
  wire [     NH*SRV_SHIFT_W-1:0] srv_dc_shift;
  wire [       NH*SRV_THR_W-1:0] srv_thr_min;
  wire [       NH*SRV_THR_W-1:0] srv_amp_init;
  wire [     NH*SRV_SHIFT_W-1:0] srv_loss_count;
  wire [  NH*SRV_LPOS_THR_W-1:0] srv_lpos_thr;
  wire [       NH*SRV_PES_W-1:0] srv_pes_k;
  wire [     NH*SRV_RATIO_W-1:0] srv_pes_r0;
  wire [      NH*SRV_SYNC_W-1:0] srv_sync;

  // conditioning
  wire [         SRV_HEAD_W-1:0] cond_head;
  wire                           cond_active;
  wire [        SRV_COUNT_W-1:0] cond_count;
  wire                           cond_y_valid;
  wire [            SRV_Y_W-1:0] cond_y;
  wire [          SRV_THR_W-1:0] cond_thr;
  wire [            SRV_D_W-1:0] cond_d;
  wire                           cond_restart;
  wire [       NH*SRV_THR_W-1:0] cond_amp;

  // pulses and the divider
  wire [         SRV_HEAD_W-1:0] pulse_div_head;
  wire                           pulse_div_active;
  wire                           pulse_frac_valid;
  wire [         FRAC_NUM_W-1:0] pulse_frac_num;
  wire [         FRAC_DEN_W-1:0] pulse_frac_den;
  wire [         SRV_HEAD_W-1:0] pulse_head;
  wire                           pulse_active;
  wire [        SRV_COUNT_W-1:0] pulse_now;
  wire                           pulse_stripe_valid;
  wire [       SRV_STRIPE_W-1:0] pulse_stripe_time;
  wire [         SRV_HEAD_W-1:0] div_head;
  wire                           div_active;
  wire                           div_frac_valid;
  wire [       SRV_FRAC_Q_W-1:0] div_frac_f;
  wire                           div_ratio_valid;
  wire [        SRV_RATIO_W-1:0] div_ratio_q;

  // frame logic
  wire                           frm_close;
  wire [         SRV_HEAD_W-1:0] frm_close_head;
  wire                           frm_bad;
  wire                           frm_lock;
  wire                           frm_loss;
  wire [          SRV_ACC_W-1:0] frm_n1;
  wire [          SRV_ACC_W-1:0] frm_d1;
  wire [          SRV_ACC_W-1:0] frm_n2;
  wire [          SRV_ACC_W-1:0] frm_d2;
  wire                           frm_lpos_bit;
  wire                           frm_lpos_erased;
  wire [               NH*2-1:0] frm_state;
  wire [         NH*SRV_D_W-1:0] frm_d;
  wire [     NH*SRV_PITCH_W-1:0] frm_pitch;
  wire [NH*SRV_PITCH_INIT_W-1:0] frm_pitch_int;

  // LPOS words, records and drops
  wire                           lpos_word_event;
  wire [         SRV_HEAD_W-1:0] lpos_word_head;
  wire                           lpos_word_erased;
  wire [      NH*LPOS_REG_W-1:0] lpos_word;
  wire                           pos_ratio_start;
  wire [         SRV_HEAD_W-1:0] pos_ratio_head;
  wire [          SRV_ACC_W-1:0] pos_ratio_num;
  wire [          SRV_ACC_W-1:0] pos_ratio_den;
  wire                           pos_rec_valid;
  wire [         SRV_HEAD_W-1:0] pos_rec_head;
  wire [          SRV_REC_W-1:0] pos_rec;
  wire                           out_drop;
  wire [         SRV_HEAD_W-1:0] out_drop_head;

  rft_srv_cond u_cond (
      .clk(clk),
      .rst_n(rst_n),
      .servo_sample(servo_sample),
      .servo_frame(servo_frame),
      .srv_enable(srv_enable),
      .srv_pitch_init(srv_pitch_init),
      .srv_thr_frac(srv_thr_frac),
      .srv_amp_decay(srv_amp_decay),
      .srv_dc_shift(srv_dc_shift),
      .srv_thr_min(srv_thr_min),
      .srv_amp_init(srv_amp_init),
      .frm_d(frm_d),
      .cond_head(cond_head),
      .cond_active(cond_active),
      .cond_count(cond_count),
      .cond_y_valid(cond_y_valid),
      .cond_y(cond_y),
      .cond_thr(cond_thr),
      .cond_d(cond_d),
      .cond_restart(cond_restart),
      .cond_amp(cond_amp)
  );

  rft_srv_pulse u_pulse (
      .clk(clk),
      .rst_n(rst_n),
      .cond_head(cond_head),
      .cond_active(cond_active),
      .cond_count(cond_count),
      .cond_y_valid(cond_y_valid),
      .cond_y(cond_y),
      .cond_thr(cond_thr),
      .cond_d(cond_d),
      .cond_restart(cond_restart),
      .srv_reverse(srv_reverse),
      .frm_state(frm_state),
      .frm_pitch_int(frm_pitch_int),
      .div_frac_valid(div_frac_valid),
      .div_frac_f(div_frac_f),
      .pulse_div_head(pulse_div_head),
      .pulse_div_active(pulse_div_active),
      .pulse_frac_valid(pulse_frac_valid),
      .pulse_frac_num(pulse_frac_num),
      .pulse_frac_den(pulse_frac_den),
      .pulse_head(pulse_head),
      .pulse_active(pulse_active),
      .pulse_now(pulse_now),
      .pulse_stripe_valid(pulse_stripe_valid),
      .pulse_stripe_time(pulse_stripe_time)
  );

  rft_srv_div u_div (
      .clk(clk),
      .rst_n(rst_n),
      .pulse_div_head(pulse_div_head),
      .pulse_div_active(pulse_div_active),
      .pulse_frac_valid(pulse_frac_valid),
      .pulse_frac_num(pulse_frac_num),
      .pulse_frac_den(pulse_frac_den),
      .pos_ratio_start(pos_ratio_start),
      .pos_ratio_head(pos_ratio_head),
      .pos_ratio_num(pos_ratio_num),
      .pos_ratio_den(pos_ratio_den),
      .div_head(div_head),
      .div_active(div_active),
      .div_frac_valid(div_frac_valid),
      .div_frac_f(div_frac_f),
      .div_ratio_valid(div_ratio_valid),
      .div_ratio_q(div_ratio_q)
  );

  rft_srv_frame u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .pulse_head(pulse_head),
      .pulse_active(pulse_active),
      .pulse_now(pulse_now),
      .pulse_stripe_valid(pulse_stripe_valid),
      .pulse_stripe_time(pulse_stripe_time),
      .srv_reverse(srv_reverse),
      .srv_pitch_init(srv_pitch_init),
      .srv_loss_count(srv_loss_count),
      .srv_lpos_thr(srv_lpos_thr),
      .frm_close(frm_close),
      .frm_close_head(frm_close_head),
      .frm_bad(frm_bad),
      .frm_lock(frm_lock),
      .frm_loss(frm_loss),
      .frm_n1(frm_n1),
      .frm_d1(frm_d1),
      .frm_n2(frm_n2),
      .frm_d2(frm_d2),
      .frm_lpos_bit(frm_lpos_bit),
      .frm_lpos_erased(frm_lpos_erased),
      .frm_state(frm_state),
      .frm_d(frm_d),
      .frm_pitch(frm_pitch),
      .frm_pitch_int(frm_pitch_int)
  );

  rft_srv_lpos u_lpos (
      .clk(clk),
      .rst_n(rst_n),
      .srv_enable(srv_enable),
      .srv_reverse(srv_reverse),
      .srv_sync(srv_sync),
      .frm_close(frm_close),
      .frm_close_head(frm_close_head),
      .frm_lock(frm_lock),
      .frm_loss(frm_loss),
      .frm_lpos_bit(frm_lpos_bit),
      .frm_lpos_erased(frm_lpos_erased),
      .lpos_word_event(lpos_word_event),
      .lpos_word_head(lpos_word_head),
      .lpos_word_erased(lpos_word_erased),
      .lpos_word(lpos_word)
  );

  rft_srv_pos u_pos (
      .clk(clk),
      .rst_n(rst_n),
      .frm_close(frm_close),
      .frm_close_head(frm_close_head),
      .frm_bad(frm_bad),
      .frm_lock(frm_lock),
      .frm_n1(frm_n1),
      .frm_d1(frm_d1),
      .frm_n2(frm_n2),
      .frm_d2(frm_d2),
      .frm_lpos_bit(frm_lpos_bit),
      .frm_lpos_erased(frm_lpos_erased),
      .srv_enable(srv_enable),
      .srv_pes_k(srv_pes_k),
      .srv_pes_r0(srv_pes_r0),
      .div_head(div_head),
      .div_active(div_active),
      .div_ratio_valid(div_ratio_valid),
      .div_ratio_q(div_ratio_q),
      .pos_ratio_start(pos_ratio_start),
      .pos_ratio_head(pos_ratio_head),
      .pos_ratio_num(pos_ratio_num),
      .pos_ratio_den(pos_ratio_den),
      .pos_rec_valid(pos_rec_valid),
      .pos_rec_head(pos_rec_head),
      .pos_rec(pos_rec)
  );

  rft_srv_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .pos_rec_valid(pos_rec_valid),
      .pos_rec_head(pos_rec_head),
      .pos_rec(pos_rec),
      .m_servo_tdata(m_servo_tdata),
      .m_servo_tvalid(m_servo_tvalid),
      .m_servo_tready(m_servo_tready),
      .m_servo_tlast(m_servo_tlast),
      .out_drop(out_drop),
      .out_drop_head(out_drop_head)
  );

  rft_srv_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .sreg_req(sreg_req),
      .sreg_write(sreg_write),
      .sreg_head(sreg_head),
      .sreg_addr(sreg_addr),
      .sreg_wdata(sreg_wdata),
      .sreg_ack(sreg_ack),
      .sreg_rdata(sreg_rdata),
      .sreg_err(sreg_err),
      .srv_irq(srv_irq),
      .srv_enable(srv_enable),
      .srv_reverse(srv_reverse),
      .srv_pitch_init(srv_pitch_init),
      .srv_thr_frac(srv_thr_frac),
      .srv_amp_decay(srv_amp_decay),
      .srv_dc_shift(srv_dc_shift),
      .srv_thr_min(srv_thr_min),
      .srv_amp_init(srv_amp_init),
      .srv_loss_count(srv_loss_count),
      .srv_lpos_thr(srv_lpos_thr),
      .srv_pes_k(srv_pes_k),
      .srv_pes_r0(srv_pes_r0),
      .srv_sync(srv_sync),
      .cond_amp(cond_amp),
      .frm_state(frm_state),
      .frm_d(frm_d),
      .frm_pitch(frm_pitch),
      .frm_close(frm_close),
      .frm_close_head(frm_close_head),
      .frm_loss(frm_loss),
      .lpos_word_event(lpos_word_event),
      .lpos_word_head(lpos_word_head),
      .lpos_word_erased(lpos_word_erased),
      .lpos_word(lpos_word),
      .pos_rec_valid(pos_rec_valid),
      .pos_rec_head(pos_rec_head),
      .pos_rec(pos_rec),
      .out_drop(out_drop),
      .out_drop_head(out_drop_head)
  );

endmodule

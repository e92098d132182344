// Servo register block: the configuration of each head, its status, the last
// record and LPOS word, six event counters and four interrupt status bits per
// head. A request from rft_ctrl is decoded in its only cycle, a write is
// applied at the edge that ends it, and the answer follows one cycle later
// with the value the register held in the request cycle.
module rft_srv_regs (
    clk,
    rst_n,
    sreg_req,
    sreg_write,
    sreg_head,
    sreg_addr,
    sreg_wdata,
    sreg_ack,
    sreg_rdata,
    sreg_err,
    srv_irq,
    srv_enable,
    srv_reverse,
    srv_pitch_init,
    srv_thr_frac,
    srv_amp_decay,
    srv_dc_shift,
    srv_thr_min,
    srv_amp_init,
    srv_loss_count,
    srv_lpos_thr,
    srv_pes_k,
    srv_pes_r0,
    srv_sync,
    cond_amp,
    frm_state,
    frm_d,
    frm_pitch,
    frm_close,
    frm_close_head,
    frm_loss,
    lpos_word_event,
    lpos_word_head,
    lpos_word_erased,
    lpos_word,
    pos_rec_valid,
    pos_rec_head,
    pos_rec,
    out_drop,
    out_drop_head
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NH = SRV_HEADS;
  localparam integer REG_W = 32;
  localparam integer OFS_W = 12;
  localparam integer LPOS_REG_W = SRV_WORD_W + 2;
  localparam integer HALF_W = SRV_REC_W / 2;
  localparam integer NUM_EVT = SRV_NUM_COUNTS;
  localparam integer COUNT_INDEX_LSB = 2;
  localparam integer COUNT_INDEX_W = 3;
  localparam integer COUNT_CODES = 1 << COUNT_INDEX_W;
  localparam integer COUNT_BLOCK_LSB = COUNT_INDEX_LSB + COUNT_INDEX_W;
  localparam [SRV_CNT_W-1:0] COUNT_MAX = {SRV_CNT_W{1'b1}};
  localparam [SRV_CNT_W-1:0] COUNT_ONE = {{(SRV_CNT_W - 1) {1'b0}}, 1'b1};

  // read-back field positions
  localparam integer F_STATUS_STATE_LSB = 0;
  localparam integer F_STATUS_D_LSB = 2;
  localparam integer F_STATUS_REVERSE = 4;
  localparam integer F_STATUS_AMP_LSB = 16;

  // register selects
  localparam integer SEL_CTRL = 0;
  localparam integer SEL_PITCH_INIT = 1;
  localparam integer SEL_DETECT = 2;
  localparam integer SEL_AMP_INIT = 3;
  localparam integer SEL_FRAME_CFG = 4;
  localparam integer SEL_PES_K = 5;
  localparam integer SEL_PES_R0 = 6;
  localparam integer SEL_SYNC = 7;
  localparam integer SEL_STATUS = 8;
  localparam integer SEL_PITCH = 9;
  localparam integer SEL_LAST_LO = 10;
  localparam integer SEL_LAST_HI = 11;
  localparam integer SEL_LPOS_WORD = 12;
  localparam integer SEL_IRQ_STATUS = 13;
  localparam integer SEL_IRQ_ENABLE = 14;
  localparam integer SEL_COUNT = 15;
  localparam integer NUM_SEL = 16;

  input wire clk;
  input wire rst_n;

  // register bus from rft_ctrl
  input wire sreg_req;
  input wire sreg_write;
  input wire [SRV_HEAD_W-1:0] sreg_head;
  input wire [OFS_W-1:0] sreg_addr;
  input wire [REG_W-1:0] sreg_wdata;
  output reg sreg_ack;
  output reg [REG_W-1:0] sreg_rdata;
  output reg sreg_err;
  output reg srv_irq;

  // configuration of every head
  output reg [NH-1:0] srv_enable;
  output reg [NH-1:0] srv_reverse;
  output reg [NH*SRV_PITCH_INIT_W-1:0] srv_pitch_init;
  output reg [NH*SRV_SHIFT_W-1:0] srv_thr_frac;
  output reg [NH*SRV_SHIFT_W-1:0] srv_amp_decay;
  output reg [NH*SRV_SHIFT_W-1:0] srv_dc_shift;
  output reg [NH*SRV_THR_W-1:0] srv_thr_min;
  output reg [NH*SRV_THR_W-1:0] srv_amp_init;
  output reg [NH*SRV_SHIFT_W-1:0] srv_loss_count;
  output reg [NH*SRV_LPOS_THR_W-1:0] srv_lpos_thr;
  output reg [NH*SRV_PES_W-1:0] srv_pes_k;
  output reg [NH*SRV_RATIO_W-1:0] srv_pes_r0;
  output reg [NH*SRV_SYNC_W-1:0] srv_sync;

  // status and events of the units
  input wire [NH*SRV_THR_W-1:0] cond_amp;
  input wire [NH*2-1:0] frm_state;
  input wire [NH*SRV_D_W-1:0] frm_d;
  input wire [NH*SRV_PITCH_W-1:0] frm_pitch;
  input wire frm_close;
  input wire [SRV_HEAD_W-1:0] frm_close_head;
  input wire frm_loss;
  input wire lpos_word_event;
  input wire [SRV_HEAD_W-1:0] lpos_word_head;
  input wire lpos_word_erased;
  input wire [NH*LPOS_REG_W-1:0] lpos_word;
  input wire pos_rec_valid;
  input wire [SRV_HEAD_W-1:0] pos_rec_head;
  input wire [SRV_REC_W-1:0] pos_rec;
  input wire out_drop;
  input wire [SRV_HEAD_W-1:0] out_drop_head;

  reg     [                   NH-1:0] sregs_ctrl_reverse;
  reg     [         NH*SRV_REC_W-1:0] sregs_last;
  reg     [         NH*SRV_IRQ_W-1:0] sregs_irq_status;
  reg     [         NH*SRV_IRQ_W-1:0] sregs_irq_enable;
  wire    [ NH*NUM_EVT*SRV_CNT_W-1:0] sregs_count;

  reg     [              NUM_SEL-1:0] sregs_sel_s0;
  wire    [        COUNT_INDEX_W-1:0] sregs_count_index_s0;
  wire                                sregs_hit_s0;
  wire                                sregs_write_s0;
  reg     [                REG_W-1:0] sregs_rdata_s0;
  reg     [                   NH-1:0] sregs_head_wr;
  reg     [              NUM_EVT-1:0] sregs_kind_valid;
  reg     [   NUM_EVT*SRV_HEAD_W-1:0] sregs_kind_head;
  wire    [    NUM_EVT*SRV_CNT_W-1:0] sregs_count_step;
  reg     [           NH*NUM_EVT-1:0] sregs_event;
  reg     [           NH*NUM_EVT-1:0] sregs_count_clear;
  reg     [         NH*SRV_IRQ_W-1:0] sregs_irq_event;
  reg     [         NH*SRV_IRQ_W-1:0] sregs_irq_clear;
  wire    [COUNT_CODES*SRV_CNT_W-1:0] sregs_count_head_s0;
  wire    [            SRV_CNT_W-1:0] sregs_count_rd_s0;
  integer                             head;
  integer                             evt;

  // decode of the request in its only cycle
  always @(*) begin
    sregs_sel_s0 = {NUM_SEL{1'b0}};
    sregs_sel_s0[SEL_CTRL] = (sreg_addr == R_SRV_CTRL);
    sregs_sel_s0[SEL_PITCH_INIT] = (sreg_addr == R_SRV_PITCH_INIT);
    sregs_sel_s0[SEL_DETECT] = (sreg_addr == R_SRV_DETECT);
    sregs_sel_s0[SEL_AMP_INIT] = (sreg_addr == R_SRV_AMP_INIT);
    sregs_sel_s0[SEL_FRAME_CFG] = (sreg_addr == R_SRV_FRAME_CFG);
    sregs_sel_s0[SEL_PES_K] = (sreg_addr == R_SRV_PES_K);
    sregs_sel_s0[SEL_PES_R0] = (sreg_addr == R_SRV_PES_R0);
    sregs_sel_s0[SEL_SYNC] = (sreg_addr == R_SRV_SYNC);
    sregs_sel_s0[SEL_STATUS] = (sreg_addr == R_SRV_STATUS);
    sregs_sel_s0[SEL_PITCH] = (sreg_addr == R_SRV_PITCH);
    sregs_sel_s0[SEL_LAST_LO] = (sreg_addr == R_SRV_LAST_LO);
    sregs_sel_s0[SEL_LAST_HI] = (sreg_addr == R_SRV_LAST_HI);
    sregs_sel_s0[SEL_LPOS_WORD] = (sreg_addr == R_SRV_LPOS_WORD);
    sregs_sel_s0[SEL_IRQ_STATUS] = (sreg_addr == R_SRV_IRQ_STATUS);
    sregs_sel_s0[SEL_IRQ_ENABLE] = (sreg_addr == R_SRV_IRQ_ENABLE);
    sregs_sel_s0[SEL_COUNT] = (sreg_addr[OFS_W-1:COUNT_BLOCK_LSB] ==
                               R_SRV_COUNT_BASE[OFS_W-1:COUNT_BLOCK_LSB]) &&
        (sreg_addr[1:0] == 2'b00) && ({29'd0, sreg_addr[COUNT_INDEX_LSB+:COUNT_INDEX_W]} < NUM_EVT);
  end

  assign sregs_count_index_s0 = sreg_addr[COUNT_INDEX_LSB+:COUNT_INDEX_W];
  assign sregs_hit_s0 = |sregs_sel_s0;
  assign sregs_write_s0 = sreg_req && sreg_write && sregs_hit_s0;

  always @(*) begin
    for (head = 0; head < NH; head = head + 1) begin
      sregs_head_wr[head] = sregs_write_s0 && (sreg_head == head[SRV_HEAD_W-1:0]);
    end
  end

  // configuration, with the direction taken when ENABLE rises
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srv_enable <= {NH{1'b0}};
      srv_reverse <= {NH{1'b0}};
      sregs_ctrl_reverse <= {NH{1'b0}};
      srv_pitch_init <= {NH{SRV_PITCH_INIT_RESET}};
      srv_thr_frac <= {NH{SRV_THR_FRAC_RESET}};
      srv_amp_decay <= {NH{SRV_AMP_DECAY_RESET}};
      srv_dc_shift <= {NH{SRV_DC_SHIFT_RESET}};
      srv_thr_min <= {NH{SRV_THR_MIN_RESET}};
      srv_amp_init <= {NH{SRV_AMP_INIT_RESET}};
      srv_loss_count <= {NH{SRV_LOSS_COUNT_RESET}};
      srv_lpos_thr <= {NH{SRV_LPOS_THR_RESET}};
      srv_pes_k <= {NH{SRV_PES_K_RESET}};
      srv_pes_r0 <= {NH{SRV_PES_R0_RESET}};
      srv_sync <= {NH{SRV_SYNC_RESET}};
      sregs_irq_enable <= {(NH * SRV_IRQ_W) {1'b0}};
    end else begin
      for (head = 0; head < NH; head = head + 1) begin
        if (sregs_head_wr[head] && sregs_sel_s0[SEL_CTRL]) begin
          srv_enable[head] <= sreg_wdata[F_SRV_ENABLE];
          sregs_ctrl_reverse[head] <= sreg_wdata[F_SRV_REVERSE];
          if (sreg_wdata[F_SRV_ENABLE] && !srv_enable[head]) begin
            srv_reverse[head] <= sreg_wdata[F_SRV_REVERSE];
          end
        end
        if (sregs_head_wr[head] && sregs_sel_s0[SEL_PITCH_INIT]) begin
          srv_pitch_init[head*SRV_PITCH_INIT_W+:SRV_PITCH_INIT_W] <=
              sreg_wdata[SRV_PITCH_INIT_W-1:0];
        end
        if (sregs_head_wr[head] && sregs_sel_s0[SEL_DETECT]) begin
          srv_thr_frac[head*SRV_SHIFT_W+:SRV_SHIFT_W] <=
              sreg_wdata[F_SRV_THR_FRAC_LSB+:SRV_SHIFT_W];
          srv_amp_decay[head*SRV_SHIFT_W+:SRV_SHIFT_W] <=
              sreg_wdata[F_SRV_AMP_DECAY_LSB+:SRV_SHIFT_W];
          srv_dc_shift[head*SRV_SHIFT_W+:SRV_SHIFT_W] <=
              sreg_wdata[F_SRV_DC_SHIFT_LSB+:SRV_SHIFT_W];
          srv_thr_min[head*SRV_THR_W+:SRV_THR_W] <= sreg_wdata[F_SRV_THR_MIN_LSB+:SRV_THR_W];
        end
        if (sregs_head_wr[head] && sregs_sel_s0[SEL_AMP_INIT]) begin
          srv_amp_init[head*SRV_THR_W+:SRV_THR_W] <= sreg_wdata[SRV_THR_W-1:0];
        end
        if (sregs_head_wr[head] && sregs_sel_s0[SEL_FRAME_CFG]) begin
          srv_loss_count[head*SRV_SHIFT_W+:SRV_SHIFT_W] <=
              sreg_wdata[F_SRV_LOSS_COUNT_LSB+:SRV_SHIFT_W];
          srv_lpos_thr[head*SRV_LPOS_THR_W+:SRV_LPOS_THR_W] <=
              sreg_wdata[F_SRV_LPOS_THR_LSB+:SRV_LPOS_THR_W];
        end
        if (sregs_head_wr[head] && sregs_sel_s0[SEL_PES_K]) begin
          srv_pes_k[head*SRV_PES_W+:SRV_PES_W] <= sreg_wdata[SRV_PES_W-1:0];
        end
        if (sregs_head_wr[head] && sregs_sel_s0[SEL_PES_R0]) begin
          srv_pes_r0[head*SRV_RATIO_W+:SRV_RATIO_W] <= sreg_wdata[SRV_RATIO_W-1:0];
        end
        if (sregs_head_wr[head] && sregs_sel_s0[SEL_SYNC]) begin
          srv_sync[head*SRV_SYNC_W+:SRV_SYNC_W] <= sreg_wdata[SRV_SYNC_W-1:0];
        end
        if (sregs_head_wr[head] && sregs_sel_s0[SEL_IRQ_ENABLE]) begin
          sregs_irq_enable[head*SRV_IRQ_W+:SRV_IRQ_W] <= sreg_wdata[SRV_IRQ_W-1:0];
        end
      end
    end
  end

  // events of each head, by counter index
  always @(*) begin
    for (head = 0; head < NH; head = head + 1) begin
      for (evt = 0; evt < NUM_EVT; evt = evt + 1) begin
        sregs_event[head*NUM_EVT+evt] = sregs_kind_valid[evt] &&
            (sregs_kind_head[evt*SRV_HEAD_W+:SRV_HEAD_W] == head[SRV_HEAD_W-1:0]);
      end
      for (evt = 0; evt < NUM_EVT; evt = evt + 1) begin
        sregs_count_clear[head*NUM_EVT+evt] = sregs_head_wr[head] && sregs_sel_s0[SEL_COUNT] &&
            (sregs_count_index_s0 == evt[COUNT_INDEX_W-1:0]);
      end
      sregs_irq_event[head*SRV_IRQ_W+SRV_IRQ_LOSS] = sregs_event[head*NUM_EVT+SRV_EVT_LOSS];
      sregs_irq_event[head*SRV_IRQ_W+SRV_IRQ_WORD] = sregs_event[head*NUM_EVT+SRV_EVT_WORD];
      sregs_irq_event[head*SRV_IRQ_W+SRV_IRQ_OVERFLOW] = sregs_event[head*NUM_EVT+SRV_EVT_OVERFLOW];
      sregs_irq_event[head*SRV_IRQ_W+SRV_IRQ_BAD] = sregs_event[head*NUM_EVT+SRV_EVT_BAD];
      sregs_irq_clear[head*SRV_IRQ_W+:SRV_IRQ_W] = sreg_wdata[SRV_IRQ_W-1:0] &
          {SRV_IRQ_W{sregs_head_wr[head] && sregs_sel_s0[SEL_IRQ_STATUS]}};
    end
  end

  // Each event comes from one unit word that names one head, so a kind of
  // event is raised for at most one head per cycle, and one incrementer per
  // kind serves the four heads' counters.
  always @(*) begin
    sregs_kind_valid = {NUM_EVT{1'b0}};
    sregs_kind_head = {(NUM_EVT * SRV_HEAD_W) {1'b0}};
    sregs_kind_valid[SRV_EVT_FRAME] = pos_rec_valid;
    sregs_kind_head[SRV_EVT_FRAME*SRV_HEAD_W+:SRV_HEAD_W] = pos_rec_head;
    sregs_kind_valid[SRV_EVT_BAD] = pos_rec_valid && pos_rec[SRV_REC_BAD];
    sregs_kind_head[SRV_EVT_BAD*SRV_HEAD_W+:SRV_HEAD_W] = pos_rec_head;
    sregs_kind_valid[SRV_EVT_LOSS] = frm_close && frm_loss;
    sregs_kind_head[SRV_EVT_LOSS*SRV_HEAD_W+:SRV_HEAD_W] = frm_close_head;
    sregs_kind_valid[SRV_EVT_WORD] = lpos_word_event;
    sregs_kind_head[SRV_EVT_WORD*SRV_HEAD_W+:SRV_HEAD_W] = lpos_word_head;
    sregs_kind_valid[SRV_EVT_ERASED] = lpos_word_event && lpos_word_erased;
    sregs_kind_head[SRV_EVT_ERASED*SRV_HEAD_W+:SRV_HEAD_W] = lpos_word_head;
    sregs_kind_valid[SRV_EVT_OVERFLOW] = out_drop;
    sregs_kind_head[SRV_EVT_OVERFLOW*SRV_HEAD_W+:SRV_HEAD_W] = out_drop_head;
  end

  // Counters and status bits: an event in the cycle of a clear wins, so the
  // bit stays set and the counter restarts at one.
  genvar kind;
  genvar counter;
  generate
    for (kind = 0; kind < NUM_EVT; kind = kind + 1) begin : g_kind
      wire [SRV_HEAD_W-1:0] event_head = sregs_kind_head[kind*SRV_HEAD_W+:SRV_HEAD_W];
      wire [SRV_CNT_W-1:0] count_now = sregs_count[({30'd0, event_head}*NUM_EVT+kind)*SRV_CNT_W+:SRV_CNT_W];

      assign sregs_count_step[kind*SRV_CNT_W+:SRV_CNT_W] =
          (count_now == COUNT_MAX) ? COUNT_MAX : count_now + COUNT_ONE;
    end

    for (counter = 0; counter < NH * NUM_EVT; counter = counter + 1) begin : g_count
      reg [SRV_CNT_W-1:0] count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {SRV_CNT_W{1'b0}};
        end else if (sregs_count_clear[counter]) begin
          count_q <= sregs_event[counter] ? COUNT_ONE : {SRV_CNT_W{1'b0}};
        end else if (sregs_event[counter]) begin
          count_q <= sregs_count_step[(counter%NUM_EVT)*SRV_CNT_W+:SRV_CNT_W];
        end
      end

      assign sregs_count[counter*SRV_CNT_W+:SRV_CNT_W] = count_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sregs_irq_status <= {(NH * SRV_IRQ_W) {1'b0}};
    else sregs_irq_status <= (sregs_irq_status & ~sregs_irq_clear) | sregs_irq_event;
  end

  // last record of each head
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sregs_last <= {(NH * SRV_REC_W) {1'b0}};
    end else begin
      for (head = 0; head < NH; head = head + 1) begin
        if (sregs_event[head*NUM_EVT+SRV_EVT_FRAME]) begin
          sregs_last[head*SRV_REC_W+:SRV_REC_W] <= pos_rec;
        end
      end
    end
  end

  // read data of the addressed head
  // The head's counters are padded to the eight codes of the index field.
  assign sregs_count_head_s0 = {
    {((COUNT_CODES - NUM_EVT) * SRV_CNT_W) {1'b0}},
    sregs_count[sreg_head*NUM_EVT*SRV_CNT_W+:NUM_EVT*SRV_CNT_W]
  };
  assign sregs_count_rd_s0 = sregs_count_head_s0[sregs_count_index_s0*SRV_CNT_W+:SRV_CNT_W];

  always @(*) begin
    sregs_rdata_s0 = {REG_W{1'b0}};
    case (sreg_addr)
      R_SRV_CTRL: begin
        sregs_rdata_s0[F_SRV_ENABLE]  = srv_enable[sreg_head];
        sregs_rdata_s0[F_SRV_REVERSE] = sregs_ctrl_reverse[sreg_head];
      end
      R_SRV_PITCH_INIT:
      sregs_rdata_s0[SRV_PITCH_INIT_W-1:0] =
          srv_pitch_init[sreg_head*SRV_PITCH_INIT_W+:SRV_PITCH_INIT_W];
      R_SRV_DETECT: begin
        sregs_rdata_s0[F_SRV_THR_FRAC_LSB+:SRV_SHIFT_W] =
            srv_thr_frac[sreg_head*SRV_SHIFT_W+:SRV_SHIFT_W];
        sregs_rdata_s0[F_SRV_AMP_DECAY_LSB+:SRV_SHIFT_W] =
            srv_amp_decay[sreg_head*SRV_SHIFT_W+:SRV_SHIFT_W];
        sregs_rdata_s0[F_SRV_DC_SHIFT_LSB+:SRV_SHIFT_W] =
            srv_dc_shift[sreg_head*SRV_SHIFT_W+:SRV_SHIFT_W];
        sregs_rdata_s0[F_SRV_THR_MIN_LSB+:SRV_THR_W] = srv_thr_min[sreg_head*SRV_THR_W+:SRV_THR_W];
      end
      R_SRV_AMP_INIT: sregs_rdata_s0[SRV_THR_W-1:0] = srv_amp_init[sreg_head*SRV_THR_W+:SRV_THR_W];
      R_SRV_FRAME_CFG: begin
        sregs_rdata_s0[F_SRV_LOSS_COUNT_LSB+:SRV_SHIFT_W] =
            srv_loss_count[sreg_head*SRV_SHIFT_W+:SRV_SHIFT_W];
        sregs_rdata_s0[F_SRV_LPOS_THR_LSB+:SRV_LPOS_THR_W] =
            srv_lpos_thr[sreg_head*SRV_LPOS_THR_W+:SRV_LPOS_THR_W];
      end
      R_SRV_PES_K: sregs_rdata_s0[SRV_PES_W-1:0] = srv_pes_k[sreg_head*SRV_PES_W+:SRV_PES_W];
      R_SRV_PES_R0:
      sregs_rdata_s0[SRV_RATIO_W-1:0] = srv_pes_r0[sreg_head*SRV_RATIO_W+:SRV_RATIO_W];
      R_SRV_SYNC: sregs_rdata_s0[SRV_SYNC_W-1:0] = srv_sync[sreg_head*SRV_SYNC_W+:SRV_SYNC_W];
      // A disabled head's status and pitch read as at reset.
      R_SRV_STATUS: begin
        if (srv_enable[sreg_head]) begin
          sregs_rdata_s0[F_STATUS_STATE_LSB+:2] = frm_state[sreg_head*2+:2];
          sregs_rdata_s0[F_STATUS_D_LSB+:SRV_D_W] = frm_d[sreg_head*SRV_D_W+:SRV_D_W];
          sregs_rdata_s0[F_STATUS_REVERSE] = srv_reverse[sreg_head];
          sregs_rdata_s0[F_STATUS_AMP_LSB+:SRV_THR_W] = cond_amp[sreg_head*SRV_THR_W+:SRV_THR_W];
        end
      end
      R_SRV_PITCH: begin
        if (srv_enable[sreg_head]) begin
          sregs_rdata_s0[SRV_PITCH_W-1:0] = frm_pitch[sreg_head*SRV_PITCH_W+:SRV_PITCH_W];
        end
      end
      R_SRV_LAST_LO: sregs_rdata_s0 = sregs_last[sreg_head*SRV_REC_W+:HALF_W];
      R_SRV_LAST_HI: sregs_rdata_s0 = sregs_last[sreg_head*SRV_REC_W+HALF_W+:HALF_W];
      R_SRV_LPOS_WORD: sregs_rdata_s0[LPOS_REG_W-1:0] = lpos_word[sreg_head*LPOS_REG_W+:LPOS_REG_W];
      R_SRV_IRQ_STATUS:
      sregs_rdata_s0[SRV_IRQ_W-1:0] = sregs_irq_status[sreg_head*SRV_IRQ_W+:SRV_IRQ_W];
      R_SRV_IRQ_ENABLE:
      sregs_rdata_s0[SRV_IRQ_W-1:0] = sregs_irq_enable[sreg_head*SRV_IRQ_W+:SRV_IRQ_W];
      default: begin
        if (sregs_sel_s0[SEL_COUNT]) sregs_rdata_s0[SRV_CNT_W-1:0] = sregs_count_rd_s0;
      end
    endcase
  end

  // response, one cycle after the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sreg_ack   <= 1'b0;
      sreg_err   <= 1'b0;
      sreg_rdata <= {REG_W{1'b0}};
    end else begin
      sreg_ack <= sreg_req;
      sreg_err <= sreg_req && !sregs_hit_s0;
      if (sreg_req) sreg_rdata <= sreg_write ? {REG_W{1'b0}} : sregs_rdata_s0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) srv_irq <= 1'b0;
    else srv_irq <= |(sregs_irq_status & sregs_irq_enable);
  end

endmodule

// Servo register block. The format registers, the last record and the six
// event counters are held once for the block and answer at every head's
// address, while control, PES gain and offset, status, LPOS word and the
// interrupt bits belong to the addressed head. A request from rft_ctrl is
// decoded in its only cycle, a write is applied at the edge that ends it, and
// the answer follows one cycle later with the value of the request cycle.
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
  output wire [NH*SRV_PITCH_INIT_W-1:0] srv_pitch_init;
  output wire [NH*SRV_SHIFT_W-1:0] srv_thr_frac;
  output wire [NH*SRV_SHIFT_W-1:0] srv_amp_decay;
  output wire [NH*SRV_SHIFT_W-1:0] srv_dc_shift;
  output wire [NH*SRV_THR_W-1:0] srv_thr_min;
  output wire [NH*SRV_THR_W-1:0] srv_amp_init;
  output wire [NH*SRV_SHIFT_W-1:0] srv_loss_count;
  output wire [NH*SRV_LPOS_THR_W-1:0] srv_lpos_thr;
  output reg [NH*SRV_PES_W-1:0] srv_pes_k;
  output reg [NH*SRV_RATIO_W-1:0] srv_pes_r0;
  output wire [NH*SRV_SYNC_W-1:0] srv_sync;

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

  // block registers
  reg     [     SRV_PITCH_INIT_W-1:0] sregs_pitch_init;
  reg     [          SRV_SHIFT_W-1:0] sregs_thr_frac;
  reg     [          SRV_SHIFT_W-1:0] sregs_amp_decay;
  reg     [          SRV_SHIFT_W-1:0] sregs_dc_shift;
  reg     [            SRV_THR_W-1:0] sregs_thr_min;
  reg     [            SRV_THR_W-1:0] sregs_amp_init;
  reg     [          SRV_SHIFT_W-1:0] sregs_loss_count;
  reg     [       SRV_LPOS_THR_W-1:0] sregs_lpos_thr;
  reg     [           SRV_SYNC_W-1:0] sregs_sync;
  reg     [            SRV_REC_W-1:0] sregs_last;
  reg     [               HALF_W-1:0] sregs_last_hi;
  wire    [    NUM_EVT*SRV_CNT_W-1:0] sregs_count;

  // head registers
  reg     [                   NH-1:0] sregs_ctrl_reverse;
  reg     [         NH*SRV_IRQ_W-1:0] sregs_irq_status;
  reg     [         NH*SRV_IRQ_W-1:0] sregs_irq_enable;

  reg     [              NUM_SEL-1:0] sregs_sel_s0;
  wire    [        COUNT_INDEX_W-1:0] sregs_count_index_s0;
  wire                                sregs_hit_s0;
  wire                                sregs_write_s0;
  wire                                sregs_read_s0;
  reg     [                   NH-1:0] sregs_head_wr;
  reg     [              NUM_EVT-1:0] sregs_count_clear;
  reg     [              NUM_EVT-1:0] sregs_kind_valid;
  reg     [         NH*SRV_IRQ_W-1:0] sregs_irq_event;
  reg     [         NH*SRV_IRQ_W-1:0] sregs_irq_clear;
  wire    [COUNT_CODES*SRV_CNT_W-1:0] sregs_count_codes;
  reg     [                REG_W-1:0] sregs_rdata_s0;
  integer                             head;
  integer                             kind;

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
  assign sregs_write_s0 = sreg_req && sreg_write;
  assign sregs_read_s0 = sreg_req && !sreg_write;

  always @(*) begin
    for (head = 0; head < NH; head = head + 1) begin
      sregs_head_wr[head] = sregs_write_s0 && (sreg_head == head[SRV_HEAD_W-1:0]);
    end
    for (kind = 0; kind < NUM_EVT; kind = kind + 1) begin
      sregs_count_clear[kind] = sregs_write_s0 && sregs_sel_s0[SEL_COUNT] &&
          (sregs_count_index_s0 == kind[COUNT_INDEX_W-1:0]);
    end
  end

  // format registers, one copy for the four heads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sregs_pitch_init <= SRV_PITCH_INIT_RESET;
      sregs_thr_frac <= SRV_THR_FRAC_RESET;
      sregs_amp_decay <= SRV_AMP_DECAY_RESET;
      sregs_dc_shift <= SRV_DC_SHIFT_RESET;
      sregs_thr_min <= SRV_THR_MIN_RESET;
      sregs_amp_init <= SRV_AMP_INIT_RESET;
      sregs_loss_count <= SRV_LOSS_COUNT_RESET;
      sregs_lpos_thr <= SRV_LPOS_THR_RESET;
      sregs_sync <= SRV_SYNC_RESET;
    end else if (sregs_write_s0) begin
      if (sregs_sel_s0[SEL_PITCH_INIT]) begin
        sregs_pitch_init <= sreg_wdata[SRV_PITCH_INIT_W-1:0];
      end
      if (sregs_sel_s0[SEL_DETECT]) begin
        sregs_thr_frac  <= sreg_wdata[F_SRV_THR_FRAC_LSB+:SRV_SHIFT_W];
        sregs_amp_decay <= sreg_wdata[F_SRV_AMP_DECAY_LSB+:SRV_SHIFT_W];
        sregs_dc_shift  <= sreg_wdata[F_SRV_DC_SHIFT_LSB+:SRV_SHIFT_W];
        sregs_thr_min   <= sreg_wdata[F_SRV_THR_MIN_LSB+:SRV_THR_W];
      end
      if (sregs_sel_s0[SEL_AMP_INIT]) begin
        sregs_amp_init <= sreg_wdata[SRV_THR_W-1:0];
      end
      if (sregs_sel_s0[SEL_FRAME_CFG]) begin
        sregs_loss_count <= sreg_wdata[F_SRV_LOSS_COUNT_LSB+:SRV_SHIFT_W];
        sregs_lpos_thr   <= sreg_wdata[F_SRV_LPOS_THR_LSB+:SRV_LPOS_THR_W];
      end
      if (sregs_sel_s0[SEL_SYNC]) begin
        sregs_sync <= sreg_wdata[SRV_SYNC_W-1:0];
      end
    end
  end

  assign srv_pitch_init = {NH{sregs_pitch_init}};
  assign srv_thr_frac = {NH{sregs_thr_frac}};
  assign srv_amp_decay = {NH{sregs_amp_decay}};
  assign srv_dc_shift = {NH{sregs_dc_shift}};
  assign srv_thr_min = {NH{sregs_thr_min}};
  assign srv_amp_init = {NH{sregs_amp_init}};
  assign srv_loss_count = {NH{sregs_loss_count}};
  assign srv_lpos_thr = {NH{sregs_lpos_thr}};
  assign srv_sync = {NH{sregs_sync}};

  // head registers, with the direction taken when ENABLE rises
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srv_enable <= {NH{1'b0}};
      srv_reverse <= {NH{1'b0}};
      sregs_ctrl_reverse <= {NH{1'b0}};
      srv_pes_k <= {NH{SRV_PES_K_RESET}};
      srv_pes_r0 <= {NH{SRV_PES_R0_RESET}};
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
        if (sregs_head_wr[head] && sregs_sel_s0[SEL_PES_K]) begin
          srv_pes_k[head*SRV_PES_W+:SRV_PES_W] <= sreg_wdata[SRV_PES_W-1:0];
        end
        if (sregs_head_wr[head] && sregs_sel_s0[SEL_PES_R0]) begin
          srv_pes_r0[head*SRV_RATIO_W+:SRV_RATIO_W] <= sreg_wdata[SRV_RATIO_W-1:0];
        end
        if (sregs_head_wr[head] && sregs_sel_s0[SEL_IRQ_ENABLE]) begin
          sregs_irq_enable[head*SRV_IRQ_W+:SRV_IRQ_W] <= sreg_wdata[SRV_IRQ_W-1:0];
        end
      end
    end
  end

  // events by kind
  always @(*) begin
    sregs_kind_valid = {NUM_EVT{1'b0}};
    sregs_kind_valid[SRV_EVT_FRAME] = pos_rec_valid;
    sregs_kind_valid[SRV_EVT_BAD] = pos_rec_valid && pos_rec[SRV_REC_BAD];
    sregs_kind_valid[SRV_EVT_LOSS] = frm_close && frm_loss;
    sregs_kind_valid[SRV_EVT_WORD] = lpos_word_event;
    sregs_kind_valid[SRV_EVT_ERASED] = lpos_word_event && lpos_word_erased;
    sregs_kind_valid[SRV_EVT_OVERFLOW] = out_drop;
  end

  // Counters of the block, saturating. Each kind of event comes from one unit
  // port with a single valid bit, so a counter steps by at most one per
  // cycle. An event in the cycle of a clear wins and the counter restarts at
  // one.
  genvar counter;
  generate
    for (counter = 0; counter < NUM_EVT; counter = counter + 1) begin : g_count
      reg  [SRV_CNT_W-1:0] count_q;
      wire                 count_step = sregs_kind_valid[counter] && !(&count_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {SRV_CNT_W{1'b0}};
        end else if (sregs_count_clear[counter]) begin
          count_q <= {{(SRV_CNT_W - 1) {1'b0}}, sregs_kind_valid[counter]};
        end else begin
          count_q <= count_q + {{(SRV_CNT_W - 1) {1'b0}}, count_step};
        end
      end

      assign sregs_count[counter*SRV_CNT_W+:SRV_CNT_W] = count_q;
    end
  endgenerate

  // interrupt status of each head, where an event also wins over its clear
  always @(*) begin
    for (head = 0; head < NH; head = head + 1) begin
      sregs_irq_event[head*SRV_IRQ_W+SRV_IRQ_LOSS] = sregs_kind_valid[SRV_EVT_LOSS] &&
          (frm_close_head == head[SRV_HEAD_W-1:0]);
      sregs_irq_event[head*SRV_IRQ_W+SRV_IRQ_WORD] = sregs_kind_valid[SRV_EVT_WORD] &&
          (lpos_word_head == head[SRV_HEAD_W-1:0]);
      sregs_irq_event[head*SRV_IRQ_W+SRV_IRQ_OVERFLOW] = sregs_kind_valid[SRV_EVT_OVERFLOW] &&
          (out_drop_head == head[SRV_HEAD_W-1:0]);
      sregs_irq_event[head*SRV_IRQ_W+SRV_IRQ_BAD] = sregs_kind_valid[SRV_EVT_BAD] &&
          (pos_rec_head == head[SRV_HEAD_W-1:0]);
      sregs_irq_clear[head*SRV_IRQ_W+:SRV_IRQ_W] = sreg_wdata[SRV_IRQ_W-1:0] &
          {SRV_IRQ_W{sregs_head_wr[head] && sregs_sel_s0[SEL_IRQ_STATUS]}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sregs_irq_status <= {(NH * SRV_IRQ_W) {1'b0}};
    else sregs_irq_status <= (sregs_irq_status & ~sregs_irq_clear) | sregs_irq_event;
  end

  // Last record of any head. A read of SRV_LAST_LO keeps the upper half of
  // the same record for SRV_LAST_HI, so the two reads always pair up even
  // when a record is made between them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sregs_last <= {SRV_REC_W{1'b0}};
      sregs_last_hi <= {HALF_W{1'b0}};
    end else begin
      if (pos_rec_valid) sregs_last <= pos_rec;
      if (sregs_read_s0 && sregs_sel_s0[SEL_LAST_LO]) sregs_last_hi <= sregs_last[HALF_W+:HALF_W];
    end
  end

  // read data, zero for a write or a refused offset, with the counters
  // padded to the eight codes of the index field
  assign sregs_count_codes = {{((COUNT_CODES - NUM_EVT) * SRV_CNT_W) {1'b0}}, sregs_count};

  always @(*) begin
    sregs_rdata_s0 = {REG_W{1'b0}};
    case (sreg_addr)
      R_SRV_CTRL: begin
        sregs_rdata_s0[F_SRV_ENABLE]  = srv_enable[sreg_head];
        sregs_rdata_s0[F_SRV_REVERSE] = sregs_ctrl_reverse[sreg_head];
      end
      R_SRV_PITCH_INIT: sregs_rdata_s0[SRV_PITCH_INIT_W-1:0] = sregs_pitch_init;
      R_SRV_DETECT: begin
        sregs_rdata_s0[F_SRV_THR_FRAC_LSB+:SRV_SHIFT_W] = sregs_thr_frac;
        sregs_rdata_s0[F_SRV_AMP_DECAY_LSB+:SRV_SHIFT_W] = sregs_amp_decay;
        sregs_rdata_s0[F_SRV_DC_SHIFT_LSB+:SRV_SHIFT_W] = sregs_dc_shift;
        sregs_rdata_s0[F_SRV_THR_MIN_LSB+:SRV_THR_W] = sregs_thr_min;
      end
      R_SRV_AMP_INIT: sregs_rdata_s0[SRV_THR_W-1:0] = sregs_amp_init;
      R_SRV_FRAME_CFG: begin
        sregs_rdata_s0[F_SRV_LOSS_COUNT_LSB+:SRV_SHIFT_W]  = sregs_loss_count;
        sregs_rdata_s0[F_SRV_LPOS_THR_LSB+:SRV_LPOS_THR_W] = sregs_lpos_thr;
      end
      R_SRV_PES_K: sregs_rdata_s0[SRV_PES_W-1:0] = srv_pes_k[sreg_head*SRV_PES_W+:SRV_PES_W];
      R_SRV_PES_R0:
      sregs_rdata_s0[SRV_RATIO_W-1:0] = srv_pes_r0[sreg_head*SRV_RATIO_W+:SRV_RATIO_W];
      R_SRV_SYNC: sregs_rdata_s0[SRV_SYNC_W-1:0] = sregs_sync;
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
      R_SRV_LAST_LO: sregs_rdata_s0 = sregs_last[HALF_W-1:0];
      R_SRV_LAST_HI: sregs_rdata_s0 = sregs_last_hi;
      R_SRV_LPOS_WORD: sregs_rdata_s0[LPOS_REG_W-1:0] = lpos_word[sreg_head*LPOS_REG_W+:LPOS_REG_W];
      R_SRV_IRQ_STATUS:
      sregs_rdata_s0[SRV_IRQ_W-1:0] = sregs_irq_status[sreg_head*SRV_IRQ_W+:SRV_IRQ_W];
      R_SRV_IRQ_ENABLE:
      sregs_rdata_s0[SRV_IRQ_W-1:0] = sregs_irq_enable[sreg_head*SRV_IRQ_W+:SRV_IRQ_W];
      default: begin
        if (sregs_sel_s0[SEL_COUNT]) begin
          sregs_rdata_s0[SRV_CNT_W-1:0] =
              sregs_count_codes[sregs_count_index_s0*SRV_CNT_W+:SRV_CNT_W];
        end
      end
    endcase
  end

  // Response one cycle after the request. The data word is loaded in every
  // cycle and is zero outside a read, which rft_ctrl ignores without an ack.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sreg_ack   <= 1'b0;
      sreg_err   <= 1'b0;
      sreg_rdata <= {REG_W{1'b0}};
    end else begin
      sreg_ack   <= sreg_req;
      sreg_err   <= sreg_req && !sregs_hit_s0;
      sreg_rdata <= sregs_read_s0 ? sregs_rdata_s0 : {REG_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) srv_irq <= 1'b0;
    else srv_irq <= |(sregs_irq_status & sregs_irq_enable);
  end

endmodule

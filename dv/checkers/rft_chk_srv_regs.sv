// Servo register rules, bound to rft_srv_regs
module rft_chk_srv_regs (
    input logic         clk,
    input logic         rst_n,
    input logic         sreg_req,
    input logic         sreg_write,
    input logic [  1:0] sreg_head,
    input logic [ 11:0] sreg_addr,
    input logic [ 31:0] sreg_wdata,
    input logic         sreg_ack,
    input logic [ 31:0] sreg_rdata,
    input logic         sreg_err,
    input logic         srv_irq,
    input logic [  3:0] srv_enable,
    input logic [  3:0] srv_reverse,
    input logic [ 51:0] srv_pitch_init,
    input logic [ 15:0] srv_thr_frac,
    input logic [ 15:0] srv_amp_decay,
    input logic [ 15:0] srv_dc_shift,
    input logic [ 47:0] srv_thr_min,
    input logic [ 47:0] srv_amp_init,
    input logic [ 15:0] srv_loss_count,
    input logic [ 23:0] srv_lpos_thr,
    input logic [ 63:0] srv_pes_k,
    input logic [ 63:0] srv_pes_r0,
    input logic [ 31:0] srv_sync,
    input logic [ 47:0] cond_amp,
    input logic [  7:0] frm_state,
    input logic [  7:0] frm_d,
    input logic [ 83:0] frm_pitch,
    input logic         frm_close,
    input logic [  1:0] frm_close_head,
    input logic         frm_loss,
    input logic         lpos_word_event,
    input logic [  1:0] lpos_word_head,
    input logic         lpos_word_erased,
    input logic [119:0] lpos_word,
    input logic         pos_rec_valid,
    input logic [  1:0] pos_rec_head,
    input logic [ 63:0] pos_rec,
    input logic         out_drop,
    input logic [  1:0] out_drop_head,
    input logic [ 95:0] sregs_count,
    input logic [ 15:0] sregs_irq_status,
    input logic [ 15:0] sregs_irq_enable,
    input logic [ 63:0] sregs_last,
    input logic [ 31:0] sregs_last_hi
);

  `include "rft_servo.vh"

  localparam int Heads = 4;
  localparam int Events = SRV_NUM_COUNTS;
  localparam logic [15:0] CountMax = 16'hFFFF;

  // offsets of the register table
  logic chk_known;
  always_comb begin
    chk_known = 1'b0;
    case (sreg_addr)
      R_SRV_CTRL, R_SRV_PITCH_INIT, R_SRV_DETECT, R_SRV_AMP_INIT, R_SRV_FRAME_CFG, R_SRV_PES_K,
      R_SRV_PES_R0, R_SRV_SYNC, R_SRV_STATUS, R_SRV_PITCH, R_SRV_LAST_LO, R_SRV_LAST_HI,
      R_SRV_LPOS_WORD, R_SRV_IRQ_STATUS, R_SRV_IRQ_ENABLE:
      chk_known = 1'b1;
      default:
      chk_known = sreg_addr >= R_SRV_COUNT_BASE && sreg_addr < R_SRV_COUNT_BASE + 12'(4 * Events) &&
          sreg_addr[1:0] == 2'b00;
    endcase
  end

  // events of each head, from the unit outputs
  logic [Heads*Events-1:0] chk_event;
  logic [Events-1:0][Heads-1:0] chk_kind;
  always_comb begin
    chk_event = '0;
    for (int h = 0; h < Heads; h++) begin
      chk_event[h*Events+SRV_EVT_FRAME] = pos_rec_valid && pos_rec_head == 2'(h);
      chk_event[h*Events+SRV_EVT_BAD] = pos_rec_valid && pos_rec_head == 2'(h) &&
          pos_rec[SRV_REC_BAD];
      chk_event[h*Events+SRV_EVT_LOSS] = frm_close && frm_loss && frm_close_head == 2'(h);
      chk_event[h*Events+SRV_EVT_WORD] = lpos_word_event && lpos_word_head == 2'(h);
      chk_event[h*Events+SRV_EVT_ERASED] = lpos_word_event && lpos_word_erased &&
          lpos_word_head == 2'(h);
      chk_event[h*Events+SRV_EVT_OVERFLOW] = out_drop && out_drop_head == 2'(h);
    end
    for (int e = 0; e < Events; e++) begin
      for (int h = 0; h < Heads; h++) chk_kind[e][h] = chk_event[h*Events+e];
    end
  end

  // The block counts every kind of event with one counter that steps by at
  // most one per cycle. The units raise each kind from one valid bit, and a
  // drop is the fate of the record made in the same cycle.
  a_event_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pos_rec_valid, frm_close, lpos_word_event, out_drop}
  ));
  a_drop_with_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_drop |-> pos_rec_valid && out_drop_head == pos_rec_head);
  for (genvar e = 0; e < Events; e++) begin : g_kind
    a_one_event :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chk_kind[e]));
  end

  // Reference state: a write is applied at the edge that ends its request
  // cycle and reaches a Block register through any head, an event in the
  // cycle of a clear wins, a counter saturates, and the direction is taken
  // when ENABLE rises. The counters add every event of their kind, so two
  // in one cycle would show as a count the block does not reach.
  logic        chk_write;
  logic        chk_read;
  logic [15:0] chk_count        [Events];
  logic [ 3:0] chk_status       [ Heads];
  logic [ 3:0] chk_irq_enable   [ Heads];
  logic [ 3:0] chk_enable;
  logic [ 3:0] chk_reverse;
  logic [ 3:0] chk_ctrl_reverse;
  logic [63:0] chk_last;
  logic [31:0] chk_last_hi;
  logic        chk_irq;

  assign chk_write = sreg_req && sreg_write && chk_known;
  assign chk_read  = sreg_req && !sreg_write && chk_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_enable <= '0;
      chk_reverse <= '0;
      chk_ctrl_reverse <= '0;
      chk_irq <= 1'b0;
      chk_last <= '0;
      chk_last_hi <= '0;
      for (int h = 0; h < Heads; h++) begin
        chk_status[h] <= '0;
        chk_irq_enable[h] <= '0;
      end
      for (int e = 0; e < Events; e++) chk_count[e] <= '0;
    end else begin
      chk_irq <= 1'b0;
      for (int h = 0; h < Heads; h++) begin
        automatic logic head_write = chk_write && sreg_head == 2'(h);
        automatic
        logic [3:0]
        status_event = {
          chk_event[h*Events+SRV_EVT_BAD],
          chk_event[h*Events+SRV_EVT_OVERFLOW],
          chk_event[h*Events+SRV_EVT_WORD],
          chk_event[h*Events+SRV_EVT_LOSS]
        };
        automatic logic [3:0] status_clear = '0;
        if (head_write && sreg_addr == R_SRV_IRQ_STATUS) status_clear = sreg_wdata[3:0];
        if ((chk_status[h] & chk_irq_enable[h]) != '0) chk_irq <= 1'b1;
        chk_status[h] <= (chk_status[h] & ~status_clear) | status_event;
        if (head_write && sreg_addr == R_SRV_IRQ_ENABLE) chk_irq_enable[h] <= sreg_wdata[3:0];
        if (head_write && sreg_addr == R_SRV_CTRL) begin
          chk_enable[h] <= sreg_wdata[F_SRV_ENABLE];
          chk_ctrl_reverse[h] <= sreg_wdata[F_SRV_REVERSE];
          if (sreg_wdata[F_SRV_ENABLE] && !chk_enable[h])
            chk_reverse[h] <= sreg_wdata[F_SRV_REVERSE];
        end
      end
      if (pos_rec_valid) chk_last <= pos_rec;
      if (chk_read && sreg_addr == R_SRV_LAST_LO) chk_last_hi <= chk_last[63:32];
      for (int e = 0; e < Events; e++) begin
        automatic logic [16:0] sum = 17'(chk_count[e]) + 17'($countones(chk_kind[e]));
        if (chk_write && sreg_addr == R_SRV_COUNT_BASE + 12'(4 * e)) begin
          chk_count[e] <= 16'($countones(chk_kind[e]));
        end else begin
          chk_count[e] <= (sum > 17'(CountMax)) ? CountMax : sum[15:0];
        end
      end
    end
  end

  // format registers of the block and the PES settings of each head, with
  // only their fields stored
  logic [23:0] chk_detect;
  logic [13:0] chk_frame_cfg;
  logic [12:0] chk_pitch_init;
  logic [11:0] chk_amp_init;
  logic [ 7:0] chk_sync;
  logic [15:0] chk_pes_k      [Heads];
  logic [15:0] chk_pes_r0     [Heads];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_detect <= 24'h30AC6;
      chk_frame_cfg <= 14'hC04;
      chk_pitch_init <= 13'h68;
      chk_amp_init <= 12'h200;
      chk_sync <= 8'hE8;
      for (int h = 0; h < Heads; h++) begin
        chk_pes_k[h]  <= 16'hE245;
        chk_pes_r0[h] <= 16'h8000;
      end
    end else if (chk_write) begin
      if (sreg_addr == R_SRV_DETECT) chk_detect <= sreg_wdata[23:0];
      if (sreg_addr == R_SRV_FRAME_CFG) chk_frame_cfg <= sreg_wdata[13:0] & 14'h3F0F;
      if (sreg_addr == R_SRV_PITCH_INIT) chk_pitch_init <= sreg_wdata[12:0];
      if (sreg_addr == R_SRV_AMP_INIT) chk_amp_init <= sreg_wdata[11:0];
      if (sreg_addr == R_SRV_SYNC) chk_sync <= sreg_wdata[7:0];
      if (sreg_addr == R_SRV_PES_K) chk_pes_k[sreg_head] <= sreg_wdata[15:0];
      if (sreg_addr == R_SRV_PES_R0) chk_pes_r0[sreg_head] <= sreg_wdata[15:0];
    end
  end

  // answer in the next cycle, refused outside the table
  logic chk_ack;
  logic chk_err;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ack <= 1'b0;
      chk_err <= 1'b0;
    end else begin
      chk_ack <= sreg_req;
      chk_err <= sreg_req && !chk_known;
    end
  end

  a_ack :
  assert property (@(posedge clk) disable iff (!rst_n) sreg_ack == chk_ack);
  a_refused :
  assert property (@(posedge clk) disable iff (!rst_n) sreg_ack |-> sreg_err == chk_err);

  for (genvar e = 0; e < Events; e++) begin : g_count
    a_count :
    assert property (@(posedge clk) disable iff (!rst_n) sregs_count[e*16+:16] == chk_count[e]);
  end
  a_last :
  assert property (@(posedge clk) disable iff (!rst_n) sregs_last == chk_last);
  a_last_hi :
  assert property (@(posedge clk) disable iff (!rst_n) sregs_last_hi == chk_last_hi);

  for (genvar h = 0; h < Heads; h++) begin : g_head
    a_status :
    assert property (@(posedge clk) disable iff (!rst_n) sregs_irq_status[4*h+:4] == chk_status[h]);
    a_irq_enable :
    assert property (@(posedge clk) disable iff (!rst_n)
        sregs_irq_enable[4*h+:4] == chk_irq_enable[h]);
    a_enable :
    assert property (@(posedge clk) disable iff (!rst_n) srv_enable[h] == chk_enable[h]);
    a_reverse :
    assert property (@(posedge clk) disable iff (!rst_n) srv_reverse[h] == chk_reverse[h]);

    // every head's copy of the configuration follows the one block value
    a_config :
    assert property (@(posedge clk) disable iff (!rst_n)
        srv_thr_frac[4*h+:4] == chk_detect[3:0] && srv_amp_decay[4*h+:4] == chk_detect[7:4] &&
        srv_dc_shift[4*h+:4] == chk_detect[11:8] && srv_thr_min[12*h+:12] == chk_detect[23:12] &&
        srv_loss_count[4*h+:4] == chk_frame_cfg[3:0] && srv_lpos_thr[6*h+:6] == chk_frame_cfg[13:8] &&
        srv_pitch_init[13*h+:13] == chk_pitch_init && srv_amp_init[12*h+:12] == chk_amp_init &&
        srv_sync[8*h+:8] == chk_sync && srv_pes_k[16*h+:16] == chk_pes_k[h] &&
        srv_pes_r0[16*h+:16] == chk_pes_r0[h]);
  end

  // interrupt request from any enabled status bit, one cycle later
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) srv_irq == chk_irq);

  // Read data of every register with the values of the request cycle, and
  // zero for a write or a refused offset.
  logic [31:0] chk_read_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_read_value <= '0;
    end else if (sreg_req) begin
      automatic int h = int'(sreg_head);
      automatic logic [31:0] value = '0;
      if (chk_read) begin
        case (sreg_addr)
          R_SRV_CTRL: value = {30'h0, chk_ctrl_reverse[h], chk_enable[h]};
          R_SRV_PITCH_INIT: value = 32'(chk_pitch_init);
          R_SRV_DETECT: value = 32'(chk_detect);
          R_SRV_AMP_INIT: value = 32'(chk_amp_init);
          R_SRV_FRAME_CFG: value = 32'(chk_frame_cfg);
          R_SRV_PES_K: value = 32'(chk_pes_k[h]);
          R_SRV_PES_R0: value = 32'(chk_pes_r0[h]);
          R_SRV_SYNC: value = 32'(chk_sync);
          R_SRV_STATUS:
          if (chk_enable[h])
            value = {
              4'h0, cond_amp[12*h+:12], 11'h0, chk_reverse[h], frm_d[2*h+:2], frm_state[2*h+:2]
            };
          R_SRV_PITCH: if (chk_enable[h]) value = 32'(frm_pitch[21*h+:21]);
          R_SRV_LAST_LO: value = chk_last[31:0];
          R_SRV_LAST_HI: value = chk_last_hi;
          R_SRV_LPOS_WORD: value = 32'(lpos_word[30*h+:30]);
          R_SRV_IRQ_STATUS: value = 32'(chk_status[h]);
          R_SRV_IRQ_ENABLE: value = 32'(chk_irq_enable[h]);
          default: begin
            for (int e = 0; e < Events; e++)
            if (sreg_addr == R_SRV_COUNT_BASE + 12'(4 * e)) value = 32'(chk_count[e]);
          end
        endcase
      end
      chk_read_value <= value;
    end
  end

  a_read :
  assert property (@(posedge clk) disable iff (!rst_n) sreg_ack |-> sreg_rdata == chk_read_value);

  c_clear_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_write && sreg_addr >= R_SRV_COUNT_BASE && pos_rec_valid);
  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) sreg_req && !chk_known);
  c_block_write_other_head :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_write && sreg_head != 2'd0 && sreg_addr inside {R_SRV_DETECT, R_SRV_PITCH_INIT});
  c_last_lo_meets_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_read && sreg_addr == R_SRV_LAST_LO && pos_rec_valid);
  c_last_hi_older :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_read && sreg_addr == R_SRV_LAST_HI && chk_last[63:32] != chk_last_hi);

endmodule

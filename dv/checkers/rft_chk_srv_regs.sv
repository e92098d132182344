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
    input logic         frm_close,
    input logic [  1:0] frm_close_head,
    input logic         frm_loss,
    input logic         lpos_word_event,
    input logic [  1:0] lpos_word_head,
    input logic         lpos_word_erased,
    input logic         pos_rec_valid,
    input logic [  1:0] pos_rec_head,
    input logic [ 63:0] pos_rec,
    input logic         out_drop,
    input logic [  1:0] out_drop_head,
    input logic [383:0] sregs_count,
    input logic [ 15:0] sregs_irq_status,
    input logic [ 15:0] sregs_irq_enable,
    input logic [255:0] sregs_last,
    input logic [  3:0] sregs_ctrl_reverse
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
  end

  // Reference state: a write is applied at the edge that ends its request
  // cycle, an event in the cycle of a clear wins, a counter saturates, and
  // the direction is taken when ENABLE rises.
  logic        chk_write;
  logic        chk_ack;
  logic        chk_err;
  logic        chk_zero;
  logic [15:0] chk_count     [Heads] [Events];
  logic [ 3:0] chk_status    [Heads];
  logic [ 3:0] chk_irq_enable[Heads];
  logic [ 3:0] chk_enable;
  logic [ 3:0] chk_reverse;
  logic [63:0] chk_last      [Heads];
  logic        chk_irq;

  assign chk_write = sreg_req && sreg_write && chk_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ack <= 1'b0;
      chk_err <= 1'b0;
      chk_zero <= 1'b0;
      chk_enable <= '0;
      chk_reverse <= '0;
      chk_irq <= 1'b0;
      for (int h = 0; h < Heads; h++) begin
        chk_status[h] <= '0;
        chk_irq_enable[h] <= '0;
        chk_last[h] <= '0;
        for (int e = 0; e < Events; e++) chk_count[h][e] <= '0;
      end
    end else begin
      chk_ack  <= sreg_req;
      chk_err  <= sreg_req && !chk_known;
      chk_zero <= sreg_req && (sreg_write || !chk_known);
      chk_irq  <= 1'b0;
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
          if (sreg_wdata[F_SRV_ENABLE] && !chk_enable[h])
            chk_reverse[h] <= sreg_wdata[F_SRV_REVERSE];
        end
        if (chk_event[h*Events+SRV_EVT_FRAME]) chk_last[h] <= pos_rec;
        for (int e = 0; e < Events; e++) begin
          if (head_write && sreg_addr == R_SRV_COUNT_BASE + 12'(4 * e)) begin
            chk_count[h][e] <= 16'(chk_event[h*Events+e]);
          end else if (chk_event[h*Events+e] && chk_count[h][e] != CountMax) begin
            chk_count[h][e] <= chk_count[h][e] + 16'd1;
          end
        end
      end
    end
  end

  // answer in the next cycle, refused outside the table, no data for a write
  a_ack :
  assert property (@(posedge clk) disable iff (!rst_n) sreg_ack == chk_ack);
  a_refused :
  assert property (@(posedge clk) disable iff (!rst_n) sreg_ack |-> sreg_err == chk_err);
  a_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) sreg_ack && chk_zero |-> sreg_rdata == '0);

  for (genvar h = 0; h < Heads; h++) begin : g_head
    for (genvar e = 0; e < Events; e++) begin : g_count
      a_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          sregs_count[(h*Events+e)*16+:16] == chk_count[h][e]);
    end
    a_status :
    assert property (@(posedge clk) disable iff (!rst_n) sregs_irq_status[4*h+:4] == chk_status[h]);
    a_irq_enable :
    assert property (@(posedge clk) disable iff (!rst_n)
        sregs_irq_enable[4*h+:4] == chk_irq_enable[h]);
    a_enable :
    assert property (@(posedge clk) disable iff (!rst_n) srv_enable[h] == chk_enable[h]);
    a_reverse :
    assert property (@(posedge clk) disable iff (!rst_n) srv_reverse[h] == chk_reverse[h]);
    a_last :
    assert property (@(posedge clk) disable iff (!rst_n) sregs_last[64*h+:64] == chk_last[h]);
  end

  // interrupt request from any enabled status bit, one cycle later
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) srv_irq == chk_irq);

  // read data of the control, status, counters and last record, with the
  // values of the request cycle
  logic        chk_read_known;
  logic [31:0] chk_read_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_read_known <= 1'b0;
      chk_read_value <= '0;
    end else begin
      chk_read_known <= 1'b0;
      if (sreg_req && !sreg_write) begin
        if (sreg_addr == R_SRV_LAST_LO) begin
          chk_read_known <= 1'b1;
          chk_read_value <= chk_last[sreg_head][31:0];
        end else if (sreg_addr == R_SRV_LAST_HI) begin
          chk_read_known <= 1'b1;
          chk_read_value <= chk_last[sreg_head][63:32];
        end else if (sreg_addr == R_SRV_IRQ_STATUS) begin
          chk_read_known <= 1'b1;
          chk_read_value <= {28'h0, chk_status[sreg_head]};
        end else if ((sreg_addr == R_SRV_STATUS || sreg_addr == R_SRV_PITCH) &&
                     !chk_enable[sreg_head]) begin
          chk_read_known <= 1'b1;
          chk_read_value <= '0;
        end else if (sreg_addr == R_SRV_CTRL) begin
          chk_read_known <= 1'b1;
          chk_read_value <= {30'h0, sregs_ctrl_reverse[sreg_head], chk_enable[sreg_head]};
        end
        for (int e = 0; e < Events; e++) begin
          if (sreg_addr == R_SRV_COUNT_BASE + 12'(4 * e)) begin
            chk_read_known <= 1'b1;
            chk_read_value <= {16'h0, chk_count[sreg_head][e]};
          end
        end
      end
    end
  end

  a_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sreg_ack && chk_read_known |-> sreg_rdata == chk_read_value);

  // configuration outputs follow the writes of their head and nothing else
  for (genvar h = 0; h < Heads; h++) begin : g_config
    wire head_write = chk_write && sreg_head == 2'(h);
    logic [31:0] chk_detect;
    logic [31:0] chk_frame_cfg;
    logic [12:0] chk_pitch_init;
    logic [11:0] chk_amp_init;
    logic [15:0] chk_pes_k;
    logic [15:0] chk_pes_r0;
    logic [7:0] chk_sync;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chk_detect <= 32'h30AC6;
        chk_frame_cfg <= 32'hC04;
        chk_pitch_init <= 13'h68;
        chk_amp_init <= 12'h200;
        chk_pes_k <= 16'hE245;
        chk_pes_r0 <= 16'h8000;
        chk_sync <= 8'hE8;
      end else if (head_write) begin
        if (sreg_addr == R_SRV_DETECT) chk_detect <= sreg_wdata;
        if (sreg_addr == R_SRV_FRAME_CFG) chk_frame_cfg <= sreg_wdata;
        if (sreg_addr == R_SRV_PITCH_INIT) chk_pitch_init <= sreg_wdata[12:0];
        if (sreg_addr == R_SRV_AMP_INIT) chk_amp_init <= sreg_wdata[11:0];
        if (sreg_addr == R_SRV_PES_K) chk_pes_k <= sreg_wdata[15:0];
        if (sreg_addr == R_SRV_PES_R0) chk_pes_r0 <= sreg_wdata[15:0];
        if (sreg_addr == R_SRV_SYNC) chk_sync <= sreg_wdata[7:0];
      end
    end

    a_config :
    assert property (@(posedge clk) disable iff (!rst_n)
        srv_thr_frac[4*h+:4] == chk_detect[3:0] && srv_amp_decay[4*h+:4] == chk_detect[7:4] &&
        srv_dc_shift[4*h+:4] == chk_detect[11:8] && srv_thr_min[12*h+:12] == chk_detect[23:12] &&
        srv_loss_count[4*h+:4] == chk_frame_cfg[3:0] && srv_lpos_thr[6*h+:6] == chk_frame_cfg[13:8] &&
        srv_pitch_init[13*h+:13] == chk_pitch_init && srv_amp_init[12*h+:12] == chk_amp_init &&
        srv_pes_k[16*h+:16] == chk_pes_k && srv_pes_r0[16*h+:16] == chk_pes_r0 &&
        srv_sync[8*h+:8] == chk_sync);
  end

  c_clear_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_write && sreg_addr >= R_SRV_COUNT_BASE && pos_rec_valid);
  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) sreg_req && !chk_known);

endmodule

// Servo position, speed and record. A frame close asks the divider for r2,
// then for r1, skipping a ratio that is not valid, and each ratio comes back
// through one multiplier into its PES. The record leaves with the last PES,
// or at the close when neither ratio runs. The frame waits in a four-entry
// ring that follows the divider's slots, and taking r2 first keeps D1 there
// for the speed. Only the ratio state of the ring is reset: a close writes
// the frame fields, and an inactive visit clears the frame count.
module rft_srv_pos (
    clk,
    rst_n,
    frm_close,
    frm_close_head,
    frm_bad,
    frm_lock,
    frm_n1,
    frm_d1,
    frm_n2,
    frm_d2,
    frm_lpos_bit,
    frm_lpos_erased,
    srv_enable,
    srv_pes_k,
    srv_pes_r0,
    div_head,
    div_active,
    div_ratio_valid,
    div_ratio_q,
    pos_ratio_start,
    pos_ratio_head,
    pos_ratio_num,
    pos_ratio_den,
    pos_rec_valid,
    pos_rec_head,
    pos_rec
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DIFF_W = SRV_RATIO_W + 1;
  localparam integer PROD_W = DIFF_W + SRV_PES_W;
  localparam integer PES_SHIFT = 12;
  localparam integer SCALED_W = PROD_W - PES_SHIFT;
  localparam integer ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_R1 = 2'd1;
  localparam [ST_W-1:0] ST_R2 = 2'd2;
  localparam signed [SCALED_W-1:0] PES_MAX = 21'sd32767;
  localparam signed [SCALED_W-1:0] PES_MIN = -21'sd32768;
  localparam integer RING_W = 6 + 2 * SRV_ACC_W + SRV_FCOUNT_W;

  input wire clk;
  input wire rst_n;
  input wire frm_close;
  // The close word's head is checked against the ring's slot by the bound
  // checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SRV_HEAD_W-1:0] frm_close_head;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire frm_bad;
  input wire frm_lock;
  input wire [SRV_ACC_W-1:0] frm_n1;
  input wire [SRV_ACC_W-1:0] frm_d1;
  input wire [SRV_ACC_W-1:0] frm_n2;
  input wire [SRV_ACC_W-1:0] frm_d2;
  input wire frm_lpos_bit;
  input wire frm_lpos_erased;
  input wire [SRV_HEADS-1:0] srv_enable;
  input wire [SRV_HEADS*SRV_PES_W-1:0] srv_pes_k;
  input wire [SRV_HEADS*SRV_RATIO_W-1:0] srv_pes_r0;
  input wire [SRV_HEAD_W-1:0] div_head;
  input wire div_active;
  input wire div_ratio_valid;
  input wire [SRV_RATIO_W-1:0] div_ratio_q;
  output reg pos_ratio_start;
  output reg [SRV_HEAD_W-1:0] pos_ratio_head;
  output reg [SRV_ACC_W-1:0] pos_ratio_num;
  output reg [SRV_ACC_W-1:0] pos_ratio_den;
  output wire pos_rec_valid;
  output reg [SRV_HEAD_W-1:0] pos_rec_head;
  output wire [SRV_REC_W-1:0] pos_rec;

  // Frame state of one head, as it rides in the ring
  localparam integer F_V1 = 0;
  localparam integer F_V2 = F_V1 + 1;
  localparam integer F_LPOS = F_V2 + 1;
  localparam integer F_ERASED = F_LPOS + 1;
  localparam integer F_BAD = F_ERASED + 1;
  localparam integer F_LOCK = F_BAD + 1;
  localparam integer F_N1 = F_LOCK + 1;
  localparam integer F_D1 = F_N1 + SRV_ACC_W;
  localparam integer F_FCOUNT = F_D1 + SRV_ACC_W;

  // r2 runs first, so D1 stays for the speed and N1 holds PES2 once r1 has
  // been asked for.
  localparam integer F_PES2 = F_N1;

  reg [ST_W-1:0] pos_st_s1;
  reg [ST_W-1:0] pos_st_s2;
  reg [ST_W-1:0] pos_st_s3;
  reg [ST_W-1:0] pos_st_s4;
  reg [RING_W-1:0] pos_ring_s1;
  reg [RING_W-1:0] pos_ring_s2;
  reg [RING_W-1:0] pos_ring_s3;
  reg [RING_W-1:0] pos_ring_s4;

  // stage 1: divider word, ratio less offset
  wire [SRV_RATIO_W-1:0] pos_r0_s1 = srv_pes_r0[div_head*SRV_RATIO_W+:SRV_RATIO_W];
  wire [DIFF_W-1:0] pos_diff_s1 = {1'b0, div_ratio_q} - {1'b0, pos_r0_s1};

  reg [SRV_HEAD_W-1:0] pos_head_s2;
  reg pos_active_s2;
  reg pos_rvalid_s2;
  reg [DIFF_W-1:0] pos_diff_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_head_s2   <= {SRV_HEAD_W{1'b0}};
      pos_active_s2 <= 1'b0;
      pos_rvalid_s2 <= 1'b0;
    end else begin
      pos_head_s2   <= div_head;
      pos_active_s2 <= div_active;
      pos_rvalid_s2 <= div_ratio_valid;
    end
  end

  always @(posedge clk) begin
    pos_diff_s2 <= pos_diff_s1;
  end

  // stage 2: gain
  wire [SRV_PES_W-1:0] pos_k_s2 = srv_pes_k[pos_head_s2*SRV_PES_W+:SRV_PES_W];
  wire signed [PROD_W-1:0] pos_prod_s2 = $signed(pos_diff_s2) * $signed(pos_k_s2);

  reg [SRV_HEAD_W-1:0] pos_head_s3;
  reg pos_active_s3;
  reg pos_rvalid_s3;
  reg [SCALED_W-1:0] pos_scaled_s3;

  // The product's twelve fraction bits are dropped by the shift.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] pos_prod_bits_s2 = pos_prod_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_head_s3   <= {SRV_HEAD_W{1'b0}};
      pos_active_s3 <= 1'b0;
      pos_rvalid_s3 <= 1'b0;
    end else begin
      pos_head_s3   <= pos_head_s2;
      pos_active_s3 <= pos_active_s2;
      pos_rvalid_s3 <= pos_rvalid_s2;
    end
  end

  always @(posedge clk) begin
    pos_scaled_s3 <= pos_prod_bits_s2[PROD_W-1:PES_SHIFT];
  end

  // stage 3: saturation
  wire signed [SCALED_W-1:0] pos_scaled_w = pos_scaled_s3;
  reg [SRV_PES_W-1:0] pos_pes_s3;
  always @(*) begin
    if (pos_scaled_w > PES_MAX) pos_pes_s3 = PES_MAX[SRV_PES_W-1:0];
    else if (pos_scaled_w < PES_MIN) pos_pes_s3 = PES_MIN[SRV_PES_W-1:0];
    else pos_pes_s3 = pos_scaled_s3[SRV_PES_W-1:0];
  end

  reg [SRV_HEAD_W-1:0] pos_head_s4;
  reg pos_active_s4;
  reg pos_rvalid_s4;
  reg [SRV_PES_W-1:0] pos_pes_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_head_s4   <= {SRV_HEAD_W{1'b0}};
      pos_active_s4 <= 1'b0;
      pos_rvalid_s4 <= 1'b0;
    end else begin
      pos_head_s4   <= pos_head_s3;
      pos_active_s4 <= pos_active_s3;
      pos_rvalid_s4 <= pos_rvalid_s3;
    end
  end

  always @(posedge clk) begin
    pos_pes_s4 <= pos_pes_s3;
  end

  // stage 4: frame close, ratio requests and the record
  wire pos_v1_s4 = pos_ring_s4[F_V1];
  wire [SRV_ACC_W-1:0] pos_n1_s4 = pos_ring_s4[F_N1+:SRV_ACC_W];
  wire [SRV_ACC_W-1:0] pos_d1_s4 = pos_ring_s4[F_D1+:SRV_ACC_W];
  wire pos_enable_s4 = srv_enable[pos_head_s4];

  wire pos_v1_new_s4 = !frm_bad && (frm_n1 < frm_d1);
  wire pos_v2_new_s4 = !frm_bad && (frm_n2 < frm_d2);
  wire pos_close_s4 = pos_active_s4 && frm_close;
  wire pos_r2_done_s4 = pos_active_s4 && pos_rvalid_s4 && (pos_st_s4 == ST_R2);
  wire pos_r1_done_s4 = pos_active_s4 && pos_rvalid_s4 && (pos_st_s4 == ST_R1);

  reg [ST_W-1:0] pos_st_next_s4;
  reg [RING_W-1:0] pos_ring_next_s4;
  reg pos_start_s4;
  reg [SRV_ACC_W-1:0] pos_num_s4;
  reg [SRV_ACC_W-1:0] pos_den_s4;
  reg pos_push_s4;

  always @(*) begin
    pos_st_next_s4 = pos_st_s4;
    pos_ring_next_s4 = pos_ring_s4;
    pos_start_s4 = 1'b0;
    pos_num_s4 = pos_n1_s4;
    pos_den_s4 = pos_d1_s4;
    pos_push_s4 = 1'b0;
    if (!pos_active_s4) begin
      pos_st_next_s4 = ST_IDLE;
      pos_ring_next_s4[F_FCOUNT+:SRV_FCOUNT_W] = {SRV_FCOUNT_W{1'b0}};
    end else if (pos_close_s4) begin
      // A close while a frame still waits would drop that frame, which the
      // checker rules out.
      pos_ring_next_s4[F_V1] = pos_v1_new_s4;
      pos_ring_next_s4[F_V2] = pos_v2_new_s4;
      pos_ring_next_s4[F_LPOS] = frm_lpos_bit;
      pos_ring_next_s4[F_ERASED] = frm_lpos_erased;
      pos_ring_next_s4[F_BAD] = frm_bad;
      pos_ring_next_s4[F_LOCK] = frm_lock;
      pos_ring_next_s4[F_N1+:SRV_ACC_W] = frm_n1;
      pos_ring_next_s4[F_D1+:SRV_ACC_W] = frm_d1;
      if (pos_v2_new_s4) begin
        pos_st_next_s4 = ST_R2;
        pos_start_s4 = 1'b1;
        pos_num_s4 = frm_n2;
        pos_den_s4 = frm_d2;
      end else if (pos_v1_new_s4) begin
        pos_st_next_s4 = ST_R1;
        pos_start_s4 = 1'b1;
        pos_num_s4 = frm_n1;
        pos_den_s4 = frm_d1;
      end else begin
        pos_st_next_s4 = ST_IDLE;
        pos_push_s4 = 1'b1;
      end
    end else if (pos_r2_done_s4) begin
      pos_ring_next_s4[F_PES2+:SRV_PES_W] = pos_pes_s4;
      if (pos_v1_s4) begin
        pos_st_next_s4 = ST_R1;
        pos_start_s4   = 1'b1;
      end else begin
        pos_st_next_s4 = ST_IDLE;
        pos_push_s4 = 1'b1;
      end
    end else if (pos_r1_done_s4) begin
      pos_st_next_s4 = ST_IDLE;
      pos_push_s4 = 1'b1;
    end
  end

  reg pos_push_s1;
  reg pos_count_s1;
  reg [SRV_PES_W-1:0] pos_pes1_s1;

  // The record is read from the ring entry the push wrote, and the frame
  // count steps after it.
  wire [SRV_FCOUNT_W-1:0] pos_fcount_s1 = pos_ring_s1[F_FCOUNT+:SRV_FCOUNT_W];
  wire [SRV_FCOUNT_W-1:0] pos_fcount_next_s1 = pos_fcount_s1 + {{(SRV_FCOUNT_W - 1) {1'b0}}, pos_count_s1};
  wire [RING_W-1:0] pos_ring_counted_s1 = {pos_fcount_next_s1, pos_ring_s1[F_FCOUNT-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_st_s1 <= ST_IDLE;
      pos_st_s2 <= ST_IDLE;
      pos_st_s3 <= ST_IDLE;
      pos_st_s4 <= ST_IDLE;
      pos_ratio_start <= 1'b0;
      pos_ratio_head <= {SRV_HEAD_W{1'b0}};
      pos_push_s1 <= 1'b0;
      pos_count_s1 <= 1'b0;
      pos_rec_head <= {SRV_HEAD_W{1'b0}};
    end else begin
      pos_st_s1 <= pos_st_next_s4;
      pos_st_s2 <= pos_st_s1;
      pos_st_s3 <= pos_st_s2;
      pos_st_s4 <= pos_st_s3;
      pos_ratio_start <= pos_start_s4;
      pos_ratio_head <= pos_head_s4;
      pos_push_s1 <= pos_push_s4;
      pos_count_s1 <= pos_push_s4 && pos_enable_s4;
      pos_rec_head <= pos_head_s4;
    end
  end

  always @(posedge clk) begin
    pos_ring_s1   <= pos_ring_next_s4;
    pos_ring_s2   <= pos_ring_counted_s1;
    pos_ring_s3   <= pos_ring_s2;
    pos_ring_s4   <= pos_ring_s3;
    pos_ratio_num <= pos_num_s4;
    pos_ratio_den <= pos_den_s4;
    pos_pes1_s1   <= pos_pes_s4;
  end

  // record fields: PES1 is always the last result, PES2 the last or the
  // one kept in N1
  wire pos_v1_s1 = pos_ring_s1[F_V1];
  wire pos_v2_s1 = pos_ring_s1[F_V2];
  wire pos_bad_s1 = pos_ring_s1[F_BAD];
  wire [SRV_PES_W-1:0] pos_pes2_s1 = pos_v1_s1 ? pos_ring_s1[F_PES2+:SRV_PES_W] : pos_pes1_s1;
  wire [SRV_SPEED_W-1:0] pos_speed_s1 = pos_bad_s1 ? {SRV_SPEED_W{1'b0}} :
      pos_ring_s1[F_D1+SRV_ACC_W-SRV_SPEED_W+:SRV_SPEED_W];

  assign pos_rec = {
    pos_ring_s1[F_LOCK],
    pos_bad_s1,
    pos_ring_s1[F_ERASED],
    pos_ring_s1[F_LPOS],
    pos_v2_s1,
    pos_v1_s1,
    pos_speed_s1,
    pos_v2_s1 ? pos_pes2_s1 : {SRV_PES_W{1'b0}},
    pos_v1_s1 ? pos_pes1_s1 : {SRV_PES_W{1'b0}},
    pos_fcount_s1,
    pos_rec_head
  };

  // A head disabled since its frame closed makes no record.
  assign pos_rec_valid = pos_push_s1 && srv_enable[pos_rec_head];

endmodule

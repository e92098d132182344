// Close word and status of the frame logic: the verdict of a visit, taken
// in stage 1, goes with the visit to the end of stage 3 and is then shown in
// the head's slot, and each head's state, D and pitch are held from its last
// visit.
module rft_srv_close (
    clk,
    rst_n,
    close_head,
    close_frame,
    close_good,
    close_loss,
    close_lpos_bit,
    close_lpos_erased,
    close_d_event,
    close_state,
    close_d,
    close_pitch,
    close_head_s3,
    close_frame_s3,
    close_good_s3,
    close_d_event_s3,
    frm_close,
    frm_close_head,
    frm_bad,
    frm_lock,
    frm_loss,
    frm_lpos_bit,
    frm_lpos_erased,
    frm_state,
    frm_d,
    frm_pitch,
    frm_pitch_int
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NH = SRV_HEADS;
  localparam integer HW = SRV_HEAD_W;
  localparam integer PW = SRV_PITCH_W;
  localparam integer PKW = SRV_PITCH_W - 1;
  localparam integer PFRAC = SRV_STRIPE_FRAC;
  localparam integer PINT_W = SRV_PITCH_INIT_W;
  localparam integer DW = SRV_D_W;
  localparam integer STW = 2;

  input wire clk;
  input wire rst_n;
  input wire [HW-1:0] close_head;
  input wire close_frame;
  input wire close_good;
  input wire close_loss;
  input wire close_lpos_bit;
  input wire close_lpos_erased;
  input wire close_d_event;
  input wire [STW-1:0] close_state;
  input wire [DW-1:0] close_d;
  input wire [PKW-1:0] close_pitch;
  output reg [HW-1:0] close_head_s3;
  output reg close_frame_s3;
  output reg close_good_s3;
  output reg close_d_event_s3;
  output reg frm_close;
  output reg [HW-1:0] frm_close_head;
  output reg frm_bad;
  output reg frm_lock;
  output reg frm_loss;
  output reg frm_lpos_bit;
  output reg frm_lpos_erased;
  output reg [NH*STW-1:0] frm_state;
  output reg [NH*DW-1:0] frm_d;
  output wire [NH*PW-1:0] frm_pitch;
  output wire [NH*PINT_W-1:0] frm_pitch_int;

  reg [HW-1:0] head_s2;
  reg frame_s2;
  reg good_s2;
  reg loss_s2;
  reg lpos_bit_s2;
  reg lpos_erased_s2;
  reg d_event_s2;
  reg loss_s3;
  reg lpos_bit_s3;
  reg lpos_erased_s3;

  // verdict through stages 2 and 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_s2 <= {HW{1'b0}};
      frame_s2 <= 1'b0;
      good_s2 <= 1'b0;
      loss_s2 <= 1'b0;
      lpos_bit_s2 <= 1'b0;
      lpos_erased_s2 <= 1'b0;
      d_event_s2 <= 1'b0;
      close_head_s3 <= {HW{1'b0}};
      close_frame_s3 <= 1'b0;
      close_good_s3 <= 1'b0;
      loss_s3 <= 1'b0;
      lpos_bit_s3 <= 1'b0;
      lpos_erased_s3 <= 1'b0;
      close_d_event_s3 <= 1'b0;
    end else begin
      head_s2 <= close_head;
      frame_s2 <= close_frame;
      good_s2 <= close_good;
      loss_s2 <= close_loss;
      lpos_bit_s2 <= close_lpos_bit;
      lpos_erased_s2 <= close_lpos_erased;
      d_event_s2 <= close_d_event;
      close_head_s3 <= head_s2;
      close_frame_s3 <= frame_s2;
      close_good_s3 <= good_s2;
      loss_s3 <= loss_s2;
      lpos_bit_s3 <= lpos_bit_s2;
      lpos_erased_s3 <= lpos_erased_s2;
      close_d_event_s3 <= d_event_s2;
    end
  end

  // close word, in the head's slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_close <= 1'b0;
      frm_close_head <= {HW{1'b0}};
      frm_bad <= 1'b0;
      frm_lock <= 1'b0;
      frm_loss <= 1'b0;
      frm_lpos_bit <= 1'b0;
      frm_lpos_erased <= 1'b0;
    end else begin
      frm_close <= close_frame_s3;
      frm_close_head <= close_head_s3;
      frm_bad <= close_frame_s3 && !close_good_s3;
      frm_lock <= close_state == SRV_ST_LOCK;
      frm_loss <= loss_s3;
      frm_lpos_bit <= lpos_bit_s3;
      frm_lpos_erased <= lpos_erased_s3;
    end
  end

  // A disabled head reports zero state and pitch. Its D stays at the
  // enable value from PITCH_INIT, so that the conditioning sees no change of
  // D when the head starts.
  wire status_on = close_state != SRV_ST_OFF;
  reg [NH*PKW-1:0] pitch_status;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_state <= {(NH * STW) {1'b0}};
      frm_d <= {(NH * DW) {1'b0}};
      pitch_status <= {(NH * PKW) {1'b0}};
    end else begin
      for (k = 0; k < NH; k = k + 1) begin
        if (close_head_s3 == k[HW-1:0]) begin
          frm_state[k*STW+:STW] <= close_state;
          frm_d[k*DW+:DW] <= close_d;
          pitch_status[k*PKW+:PKW] <= status_on ? close_pitch : {PKW{1'b0}};
        end
      end
    end
  end

  // P stays below 2^20, so the status keeps 20 bits of it.
  genvar g;
  generate
    for (g = 0; g < NH; g = g + 1) begin : g_pitch
      assign frm_pitch[g*PW+:PW] = {1'b0, pitch_status[g*PKW+:PKW]};
      assign frm_pitch_int[g*PINT_W+:PINT_W] = pitch_status[g*PKW+PFRAC+:PINT_W];
    end
  endgenerate

endmodule

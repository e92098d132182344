// Time differences of a frame visit and their limits: the stripe interval
// against the pitch and as a history entry, the age of the last stripe for
// the burst timeout, and the burst offset or frame age against the frame
// windows. A visit needs the interval only with a stripe and the age only
// without one, and the offset only in a placement visit, where the close on
// time is not tested, so one subtractor serves each pair. The frame logic
// runs this in stage 0 and registers the results for the decisions of
// stage 1.
module rft_srv_burst (
    burst_stripe,
    burst_pend,
    burst_time,
    burst_now,
    burst_last,
    burst_pitch,
    burst_period,
    burst_start,
    burst_interval,
    burst_gap,
    burst_short,
    burst_timeout,
    burst_stray,
    burst_place,
    burst_late
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TW = SRV_STRIPE_W;
  localparam integer CW = SRV_COUNT_W;
  localparam integer PFRAC = SRV_STRIPE_FRAC;
  localparam integer PKW = SRV_PITCH_W - 1;
  localparam integer HIST_W = SRV_HIST_W;
  localparam integer HIST_SHIFT = SRV_STRIPE_FRAC - 3;
  localparam integer SW = TW + 4;
  localparam signed [SW-1:0] STEP = 8;
  localparam [HIST_W-1:0] HIST_MAX = {HIST_W{1'b1}};

  input wire burst_stripe;
  input wire burst_pend;
  input wire [TW-1:0] burst_time;
  input wire [CW-1:0] burst_now;
  input wire [TW-1:0] burst_last;
  input wire [PKW-1:0] burst_pitch;
  input wire [TW-1:0] burst_period;
  input wire [TW-1:0] burst_start;
  output wire [HIST_W-1:0] burst_interval;
  output wire burst_gap;
  output wire burst_short;
  output wire burst_timeout;
  output wire burst_stray;
  output reg [1:0] burst_place;
  output wire burst_late;

  wire [TW-1:0] now_time = {burst_now, {PFRAC{1'b0}}};

  // stripe interval, or the age of the last stripe
  wire [TW-1:0] mark = burst_stripe ? burst_time : now_time;
  wire [TW-1:0] interval = mark - burst_last;

  // pitch limits: 1.5 P, P / 2 and 2 P
  wire [ PKW:0] pitch_wide = {1'b0, burst_pitch} + {2'b0, burst_pitch[PKW-1:1]};
  assign burst_gap = interval > {{(TW - PKW - 1) {1'b0}}, pitch_wide};
  assign burst_short = interval < {{(TW - PKW + 1) {1'b0}}, burst_pitch[PKW-1:1]};
  assign burst_timeout = interval > {{(TW - PKW - 1) {1'b0}}, burst_pitch, 1'b0};

  // history entry: samples with 3 fraction bits, saturated
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TW-HIST_SHIFT-1:0] interval_q = interval[TW-1:HIST_SHIFT];
  /* verilator lint_on UNUSEDSIGNAL */
  assign burst_interval = (interval_q > {{(TW - HIST_SHIFT - HIST_W) {1'b0}}, HIST_MAX}) ?
      HIST_MAX : interval_q[HIST_W-1:0];

  // burst offset from F, or the age of the frame
  wire [TW-1:0] frame_mark = burst_pend ? burst_last : now_time;
  wire [TW-1:0] offset = frame_mark - burst_start;

  // The offset o lies below floor(k T / 8) exactly when 8 (o + 1) <= k T,
  // so the three position edges are met by one difference against 0, 2 T
  // and 4 T.
  wire signed [SW-1:0] period_wide = {{(SW - TW) {1'b0}}, burst_period};
  wire signed [SW-1:0] offset_wide = {{(SW - TW) {offset[TW-1]}}, offset};
  wire signed [SW-1:0] position = (offset_wide <<< 3) + STEP - period_wide;

  always @* begin
    if (position <= $signed({SW{1'b0}})) burst_place = 2'd0;
    else if (position <= (period_wide <<< 1)) burst_place = 2'd1;
    else if (position <= (period_wide <<< 2)) burst_place = 2'd2;
    else burst_place = 2'd3;
  end

  // The offset is below -T/16 exactly when its complement, -o - 1, is at
  // least T/16, which needs no negation.
  wire signed [SW-1:0] edge_early = period_wide >>> 4;
  wire signed [SW-1:0] edge_late = period_wide - edge_early;
  wire early = ~offset_wide >= edge_early;

  assign burst_late  = offset_wide >= edge_late;
  assign burst_stray = early || burst_late;

endmodule

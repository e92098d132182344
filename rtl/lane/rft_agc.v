// Fine gain and AFE control bus of one lane. Each front-end word is scaled
// by its track's fine gain in one stage. In the same slot the track's VGA and
// offset codes are compared with the codes last sent for that track, which
// ride in a four-entry ring, and a difference sends one update on the bus.
module rft_agc #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    fe_valid,
    fe_track,
    fe_sample,
    fe_flags,
    fe_ofs_code,
    lregs_trk_ctrl,
    lregs_agc_cfg,
    lregs_agc_loop,
    agc_valid,
    agc_track,
    agc_sample,
    agc_flags,
    afe_valid,
    afe_track,
    afe_vga,
    afe_offset
);

  // The shared includes hold every constant of the lane.
  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;

  // register fields
  localparam integer GAIN_W = 10;
  localparam integer GAIN_FRAC = 8;
  localparam integer CFG_GAIN_LSB = 0;
  localparam integer CFG_VGA_LSB = 16;

  // datapath widths
  localparam integer PROD_W = X_W + GAIN_W + 1;
  localparam integer SCALED_W = PROD_W - GAIN_FRAC;
  localparam integer SENT_W = VGA_W + OFS_W;
  localparam [SLOT_W:0] TRACK_SLOTS = TPL[SLOT_W:0];

  // The gain word is one stage behind the front end, whose slot is zero in
  // reset, so its slot resets to the last one and the order holds across the
  // release of reset.
  localparam [SLOT_W-1:0] TRACK_RESET = {SLOT_W{1'b1}};

  localparam signed [X_W-1:0] SAMPLE_MAX = {1'b0, {(X_W - 1) {1'b1}}};
  localparam signed [X_W-1:0] SAMPLE_MIN = {1'b1, {(X_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire fe_valid;
  input wire [SLOT_W-1:0] fe_track;
  input wire [X_W-1:0] fe_sample;
  input wire [FLAG_W-1:0] fe_flags;
  input wire [OFS_W-1:0] fe_ofs_code;
  input wire [TPL*REG_W-1:0] lregs_trk_ctrl;
  input wire [TPL*REG_W-1:0] lregs_agc_cfg;
  // The gain loop is not built yet, so its register image is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TPL*REG_W-1:0] lregs_agc_loop;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg agc_valid;
  output reg [SLOT_W-1:0] agc_track;
  output reg [X_W-1:0] agc_sample;
  output reg [FLAG_W-1:0] agc_flags;
  output reg afe_valid;
  output reg [SLOT_W-1:0] afe_track;
  output reg [VGA_W-1:0] afe_vga;
  output reg [OFS_W-1:0] afe_offset;

  // One track's register image, zero for slots without a track
  function [REG_W-1:0] track_reg;
    input [TPL*REG_W-1:0] image;
    input [SLOT_W-1:0] slot;
    integer k;
    begin
      track_reg = {REG_W{1'b0}};
      for (k = 0; k < TPL; k = k + 1) begin
        if (slot == k[SLOT_W-1:0]) track_reg = image[k*REG_W+:REG_W];
      end
    end
  endfunction

  // Only a few fields of each register image are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REG_W-1:0] agc_ctrl_s1 = track_reg(lregs_trk_ctrl, fe_track);
  wire [REG_W-1:0] agc_cfg_s1 = track_reg(lregs_agc_cfg, fe_track);
  /* verilator lint_on UNUSEDSIGNAL */

  wire agc_slot_used_s1 = {1'b0, fe_track} < TRACK_SLOTS;
  wire agc_en_s1 = agc_ctrl_s1[F_CTRL_ENABLE];

  // Gain and VGA code of the word's track come from the registers until the
  // gain loop drives them.
  wire [GAIN_W-1:0] agc_gain_s1 = agc_cfg_s1[CFG_GAIN_LSB+:GAIN_W];
  wire [VGA_W-1:0] agc_vga_s1 = agc_cfg_s1[CFG_VGA_LSB+:VGA_W];

  // fine gain
  wire signed [PROD_W-1:0] agc_prod_s1 = $signed(fe_sample) * $signed({1'b0, agc_gain_s1});
  // The rounded product keeps its integer bits only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] agc_round_s1 = agc_prod_s1 + $signed(
      {{(PROD_W - GAIN_FRAC) {1'b0}}, 1'b1, {(GAIN_FRAC - 1) {1'b0}}}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] agc_scaled_s1 = agc_round_s1[GAIN_FRAC+:SCALED_W];
  wire agc_over_s1 = (agc_scaled_s1[SCALED_W-1:X_W-1] != {(SCALED_W - X_W + 1) {1'b0}}) &
      (agc_scaled_s1[SCALED_W-1:X_W-1] != {(SCALED_W - X_W + 1) {1'b1}});
  wire [X_W-1:0] agc_sample_s1 = !agc_over_s1 ? agc_scaled_s1[X_W-1:0] :
      agc_scaled_s1[SCALED_W-1] ? SAMPLE_MIN : SAMPLE_MAX;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_valid  <= 1'b0;
      agc_track  <= TRACK_RESET;
      agc_sample <= {X_W{1'b0}};
      agc_flags  <= {FLAG_W{1'b0}};
    end else begin
      agc_valid  <= fe_valid;
      agc_track  <= fe_track;
      agc_sample <= agc_sample_s1;
      agc_flags  <= fe_flags;
    end
  end

  // Codes last sent per track. The ring entry at position 1 belongs to the
  // track of the word at the input, and it comes back there one frame later.
  reg [SENT_W-1:0] agc_sent_s1;
  reg [SENT_W-1:0] agc_sent_s2;
  reg [SENT_W-1:0] agc_sent_s3;
  reg [SENT_W-1:0] agc_sent_s4;
  reg agc_fresh_s1;
  reg agc_fresh_s2;
  reg agc_fresh_s3;
  reg agc_fresh_s4;
  reg agc_en_seen_s1;
  reg agc_en_seen_s2;
  reg agc_en_seen_s3;
  reg agc_en_seen_s4;

  wire [SENT_W-1:0] agc_codes_s1 = {agc_vga_s1, fe_ofs_code};
  wire agc_rise_s1 = agc_en_s1 & ~agc_en_seen_s1;
  wire agc_send_s1 = agc_slot_used_s1 & (agc_fresh_s1 | agc_rise_s1 | (agc_codes_s1 != agc_sent_s1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_sent_s1 <= {SENT_W{1'b0}};
      agc_sent_s2 <= {SENT_W{1'b0}};
      agc_sent_s3 <= {SENT_W{1'b0}};
      agc_sent_s4 <= {SENT_W{1'b0}};
      agc_fresh_s1 <= 1'b1;
      agc_fresh_s2 <= 1'b1;
      agc_fresh_s3 <= 1'b1;
      agc_fresh_s4 <= 1'b1;
      agc_en_seen_s1 <= 1'b0;
      agc_en_seen_s2 <= 1'b0;
      agc_en_seen_s3 <= 1'b0;
      agc_en_seen_s4 <= 1'b0;
    end else begin
      agc_sent_s2 <= agc_send_s1 ? agc_codes_s1 : agc_sent_s1;
      agc_sent_s3 <= agc_sent_s2;
      agc_sent_s4 <= agc_sent_s3;
      agc_sent_s1 <= agc_sent_s4;
      agc_fresh_s2 <= agc_fresh_s1 & ~agc_slot_used_s1;
      agc_fresh_s3 <= agc_fresh_s2;
      agc_fresh_s4 <= agc_fresh_s3;
      agc_fresh_s1 <= agc_fresh_s4;
      agc_en_seen_s2 <= agc_en_s1;
      agc_en_seen_s3 <= agc_en_seen_s2;
      agc_en_seen_s4 <= agc_en_seen_s3;
      agc_en_seen_s1 <= agc_en_seen_s4;
    end
  end

  // AFE control bus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      afe_valid <= 1'b0;
      afe_track <= {SLOT_W{1'b0}};
      afe_vga <= {VGA_W{1'b0}};
      afe_offset <= {OFS_W{1'b0}};
    end else begin
      afe_valid <= agc_send_s1;
      afe_track <= fe_track;
      afe_vga <= agc_vga_s1;
      afe_offset <= fe_ofs_code;
    end
  end

endmodule

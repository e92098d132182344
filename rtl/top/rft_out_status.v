// Per-track ring state against the scheduler's next row, and the lag of every
// track behind the leading track, registered for the row decisions. A found
// track always leads a flywheeled one, and a flywheeled track leads only
// while no track is found. Rows and positions count from each track's base.
module rft_out_status #(
    parameter integer NUM_LANES = 8,
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    out_next_row,
    out_skew_limit,
    out_base,
    seg_count,
    seg_head_row,
    frm_pos,
    frm_pos_found,
    frm_active,
    lregs_enable,
    out_st_enable,
    out_st_active,
    out_st_found,
    out_st_has,
    out_st_full,
    out_st_equal,
    out_st_below,
    out_st_lag,
    out_st_before,
    out_st_lead_pos,
    out_st_lead_live
);

  // The shared include holds every constant of the block.
  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NL = NUM_LANES;
  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer NT = NUM_LANES * TRACKS_PER_LANE;
  localparam integer CNT_W3 = 3;
  localparam integer LEAD_W = POS_W + 2;
  localparam integer LANE_PAD = 4;
  localparam integer GROUPS = 4;
  localparam [CNT_W3-1:0] COUNT_FULL = RING_SEGS[CNT_W3-1:0];

  input wire clk;
  input wire rst_n;

  // next row to decide and skew limit
  input wire [ROW_W-1:0] out_next_row;
  input wire [SKEW_LIMIT_W-1:0] out_skew_limit;
  input wire [NT*ROW_W-1:0] out_base;

  // lane state
  input wire [NT*CNT_W3-1:0] seg_count;
  input wire [NT*ROW_W-1:0] seg_head_row;
  input wire [NT*POS_W-1:0] frm_pos;
  input wire [NT-1:0] frm_pos_found;
  input wire [NT-1:0] frm_active;
  input wire [NT-1:0] lregs_enable;

  // registered status per track
  output reg [NT-1:0] out_st_enable;
  output reg [NT-1:0] out_st_active;
  output reg [NT-1:0] out_st_found;
  output reg [NT-1:0] out_st_has;
  output reg [NT-1:0] out_st_full;
  output reg [NT-1:0] out_st_equal;
  output reg [NT-1:0] out_st_below;
  output reg [NT-1:0] out_st_lag;
  output reg [NT-1:0] out_st_before;
  output wire [POS_W-1:0] out_st_lead_pos;
  output wire out_st_lead_live;

  // larger of two leader candidates
  function [LEAD_W-1:0] later;
    input [LEAD_W-1:0] first;
    input [LEAD_W-1:0] second;
    begin
      later = first > second ? first : second;
    end
  endfunction

  integer t;
  genvar lane;
  genvar slot;
  genvar node;
  genvar trk;

  // positions from each track's base
  wire [POS_W-1:0] out_pos_s0 [0:NT-1];
  wire [ROW_W-1:0] out_head_s0[0:NT-1];

  generate
    for (trk = 0; trk < NT; trk = trk + 1) begin : g_base
      assign out_pos_s0[trk] = frm_pos[trk*POS_W+:POS_W] +
          {out_base[trk*ROW_W+:ROW_W], {CW_BIT_W{1'b0}}};
      assign out_head_s0[trk] = seg_head_row[trk*ROW_W+:ROW_W] + out_base[trk*ROW_W+:ROW_W];
    end
  endgenerate

  // leader candidates, {found, live, position} so that a found track always
  // wins and a live one beats an empty slot
  wire [LEAD_W-1:0] out_cand_s0[0:NL*LANE_PAD-1];

  generate
    for (lane = 0; lane < NL; lane = lane + 1) begin : g_lane
      for (slot = 0; slot < LANE_PAD; slot = slot + 1) begin : g_slot
        if (slot < TPL) begin : g_track
          localparam integer IDX = lane * TPL + slot;
          wire lead_live = frm_active[IDX] & lregs_enable[IDX];

          assign out_cand_s0[lane*LANE_PAD+slot] = lead_live ?
              {frm_pos_found[IDX], 1'b1, out_pos_s0[IDX]} : {LEAD_W{1'b0}};
        end else begin : g_none
          assign out_cand_s0[lane*LANE_PAD+slot] = {LEAD_W{1'b0}};
        end
      end
    end
  endgenerate

  // pair maxima, registered so that the lane ports see one compare
  reg [LEAD_W-1:0] out_pair_s1 [  0:NL*2-1];
  reg [LEAD_W-1:0] out_group_s2[0:GROUPS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < NL * 2; t = t + 1) begin
        out_pair_s1[t] <= {LEAD_W{1'b0}};
      end
    end else begin
      for (t = 0; t < NL * 2; t = t + 1) begin
        out_pair_s1[t] <= later(out_cand_s0[2*t], out_cand_s0[2*t+1]);
      end
    end
  end

  // The leader takes two compares per stage, over two lanes here and over
  // the groups next, because three in a row do not fit the cycle.
  wire [LEAD_W-1:0] out_lane_lead_s1[0:GROUPS*2-1];
  wire [LEAD_W-1:0] out_half_s2[0:1];

  generate
    for (node = 0; node < GROUPS * 2; node = node + 1) begin : g_lane_lead
      if (node < NL) begin : g_built
        assign out_lane_lead_s1[node] = later(out_pair_s1[2*node], out_pair_s1[2*node+1]);
      end else begin : g_none
        assign out_lane_lead_s1[node] = {LEAD_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < GROUPS; t = t + 1) begin
        out_group_s2[t] <= {LEAD_W{1'b0}};
      end
    end else begin
      for (t = 0; t < GROUPS; t = t + 1) begin
        out_group_s2[t] <= later(out_lane_lead_s1[2*t], out_lane_lead_s1[2*t+1]);
      end
    end
  end

  // leader over the groups
  generate
    for (node = 0; node < 2; node = node + 1) begin : g_half
      assign out_half_s2[node] = later(out_group_s2[2*node], out_group_s2[2*node+1]);
    end
  endgenerate

  wire [LEAD_W-1:0] out_lead_s2 = later(out_half_s2[0], out_half_s2[1]);

  // A track lags when its position is at most the leader's minus the limit
  // minus one. A negative threshold lets no track lag.
  reg [LEAD_W-1:0] out_lead_s3;
  reg [POS_W-1:0] out_thresh_s4;
  reg out_lead_ok_s4;
  wire [ POS_W:0]   out_thresh_s3 = {1'b0, out_lead_s3[POS_W-1:0]} -
      {{(POS_W + 1 - SKEW_LIMIT_W) {1'b0}}, out_skew_limit} - 1'b1;

  assign out_st_lead_pos  = out_lead_s3[POS_W-1:0];
  assign out_st_lead_live = out_lead_s3[POS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_lead_s3 <= {LEAD_W{1'b0}};
      out_thresh_s4 <= {POS_W{1'b0}};
      out_lead_ok_s4 <= 1'b0;
    end else begin
      out_lead_s3 <= out_lead_s2;
      out_thresh_s4 <= out_thresh_s3[POS_W-1:0];
      out_lead_ok_s4 <= out_lead_s3[POS_W] && !out_thresh_s3[POS_W];
    end
  end

  // ring state against the row, and the lag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_st_enable <= {NT{1'b0}};
      out_st_active <= {NT{1'b0}};
      out_st_found <= {NT{1'b0}};
      out_st_has <= {NT{1'b0}};
      out_st_full <= {NT{1'b0}};
      out_st_equal <= {NT{1'b0}};
      out_st_below <= {NT{1'b0}};
      out_st_lag <= {NT{1'b0}};
      out_st_before <= {NT{1'b0}};
    end else begin
      out_st_enable <= lregs_enable;
      out_st_active <= frm_active;
      out_st_found  <= frm_pos_found;
      for (t = 0; t < NT; t = t + 1) begin
        out_st_has[t] <= seg_count[t*CNT_W3+:CNT_W3] != {CNT_W3{1'b0}};
        out_st_full[t] <= seg_count[t*CNT_W3+:CNT_W3] == COUNT_FULL;
        out_st_equal[t] <= out_head_s0[t] == out_next_row;
        out_st_below[t] <= out_head_s0[t] < out_next_row;
        out_st_lag[t] <= out_lead_ok_s4 && out_pos_s0[t] <= out_thresh_s4[POS_W-1:0];
        out_st_before[t] <= out_next_row < out_base[t*ROW_W+:ROW_W];
      end
    end
  end

endmodule

// Survivor memory of the detector, a circular buffer of 128 steps per track.
// Δ goes into one of four banks by step, so a read of one row returns a whole
// group of four steps. Decisions, y and flags of a group are gathered in a
// per-track holding ring and written as one row with the group's last step.
module rft_sova_surv #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    surv_wr_en,
    surv_wr_track,
    surv_wr_step,
    acs_dec,
    acs_delta,
    acs_y,
    acs_flags,
    surv_rd_en,
    surv_rd_row,
    surv_rd_delta,
    surv_rd_info
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer TRACK_W = $clog2(TPL);
  localparam integer GROUP_STEPS = 1 << SOVA_GROUP_LOG;
  localparam integer GROUP_W = SOVA_STEP_W - SOVA_GROUP_LOG;
  localparam integer SURV_DEPTH = TPL * (1 << GROUP_W);
  localparam integer SURV_ROW_W = TRACK_W + GROUP_W;
  localparam integer STEP_DELTA_W = SOVA_STATES * SOVA_DELTA_W;
  localparam integer STEP_INFO_W = SOVA_STATES + Y_W + SOVA_FLAG_W;
  localparam integer HOLD_W = (GROUP_STEPS - 1) * STEP_INFO_W;
  localparam integer GROUP_INFO_W = GROUP_STEPS * STEP_INFO_W;
  localparam [SOVA_GROUP_LOG-1:0] LAST_IN_GROUP = {SOVA_GROUP_LOG{1'b1}};

  input wire clk;
  input wire surv_wr_en;
  input wire [TRACK_W-1:0] surv_wr_track;
  input wire [SOVA_STEP_W-1:0] surv_wr_step;
  input wire [SOVA_STATES-1:0] acs_dec;
  input wire [STEP_DELTA_W-1:0] acs_delta;
  input wire [Y_W-1:0] acs_y;
  input wire [SOVA_FLAG_W-1:0] acs_flags;
  input wire surv_rd_en;
  input wire [SURV_ROW_W-1:0] surv_rd_row;
  output wire [GROUP_STEPS*STEP_DELTA_W-1:0] surv_rd_delta;
  output wire [GROUP_INFO_W-1:0] surv_rd_info;

  integer slot;

  wire [SURV_ROW_W-1:0] surv_wr_row = {surv_wr_track, surv_wr_step[SOVA_STEP_W-1:SOVA_GROUP_LOG]};
  wire [SOVA_GROUP_LOG-1:0] surv_wr_bank = surv_wr_step[SOVA_GROUP_LOG-1:0];
  wire [STEP_INFO_W-1:0] surv_wr_info = {acs_flags, acs_y, acs_dec};

  // Holding ring, newest step on top. The head entry belongs to the track of
  // the incoming word, and it is complete when the group's last step arrives.
  // It holds data only, because a restart begins a new group at step 0.
  reg [HOLD_W-1:0] surv_hold_ring_q[0:FRAME_LEN-1];
  wire surv_group_done = surv_wr_en && (surv_wr_bank == LAST_IN_GROUP);

  always @(posedge clk) begin
    for (slot = 0; slot < FRAME_LEN - 1; slot = slot + 1) begin
      surv_hold_ring_q[slot] <= surv_hold_ring_q[slot+1];
    end
    if (surv_wr_en && !surv_group_done) begin
      surv_hold_ring_q[FRAME_LEN-1] <= {surv_wr_info, surv_hold_ring_q[0][HOLD_W-1:STEP_INFO_W]};
    end else begin
      surv_hold_ring_q[FRAME_LEN-1] <= surv_hold_ring_q[0];
    end
  end

  // Δ banks
  genvar bank;
  generate
    for (bank = 0; bank < GROUP_STEPS; bank = bank + 1) begin : g_bank
      localparam [SOVA_GROUP_LOG-1:0] BANK = bank;

      rft_ram_1r1w #(
          .DEPTH(SURV_DEPTH),
          .WIDTH(STEP_DELTA_W),
          .FORCE_MACRO(1)
      ) u_delta (
          .clk(clk),
          .wr_en(surv_wr_en && (surv_wr_bank == BANK)),
          .wr_addr(surv_wr_row),
          .wr_data(acs_delta),
          .rd_en(surv_rd_en),
          .rd_addr(surv_rd_row),
          .rd_data(surv_rd_delta[bank*STEP_DELTA_W+:STEP_DELTA_W])
      );
    end
  endgenerate

  // decisions, y and flags of whole groups
  rft_ram_1r1w #(
      .DEPTH(SURV_DEPTH),
      .WIDTH(GROUP_INFO_W),
      .FORCE_MACRO(1)
  ) u_info (
      .clk(clk),
      .wr_en(surv_group_done),
      .wr_addr(surv_wr_row),
      .wr_data({surv_wr_info, surv_hold_ring_q[0]}),
      .rd_en(surv_rd_en),
      .rd_addr(surv_rd_row),
      .rd_data(surv_rd_info)
  );

endmodule

// Back half of the detector. Every ACS step goes into the survivor memory, and
// every 32 steps a track raises a traceback job for the lane's one engine. The
// engine's decisions wait in the retiming buffer, and decision j of a track
// leaves in its slot when the track writes step j + SOVA_RELEASE_LAG, so nothing
// but the track's own step count decides when a decision leaves.
module rft_sova_back #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    acs_valid,
    acs_track,
    acs_dec,
    acs_delta,
    acs_y,
    acs_flags,
    acs_best,
    acs_restart,
    sova_valid,
    sova_track,
    sova_bit,
    sova_rel,
    sova_y,
    sova_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer TRACK_W = $clog2(TPL);

  // step numbering
  localparam integer COUNT_W = SOVA_STEP_W + 1;
  localparam integer GROUP_W = SOVA_STEP_W - SOVA_GROUP_LOG;
  localparam integer BLOCK_LOG = 5;
  localparam integer RTM_INDEX_W = BLOCK_LOG + 1;

  // A job covers merge depth 32, window 16 and block 32, so it starts 79
  // steps after its oldest decision.
  localparam integer JOB_SPAN = 79;
  localparam [SOVA_STEP_W-1:0] RELEASE_STEP = SOVA_RELEASE_LAG[SOVA_STEP_W-1:0];
  localparam [COUNT_W-1:0] JOB_FIRST = JOB_SPAN[COUNT_W-1:0];
  localparam [BLOCK_LOG-1:0] JOB_PHASE = JOB_SPAN[BLOCK_LOG-1:0];
  localparam [COUNT_W-1:0] RELEASE_FIRST = SOVA_RELEASE_LAG[COUNT_W-1:0];
  localparam [RTM_INDEX_W-1:0] RELEASE_OFFSET = SOVA_RELEASE_LAG[RTM_INDEX_W-1:0];

  // memory geometry
  localparam integer SURV_ROW_W = TRACK_W + GROUP_W;
  localparam integer RTM_ROW_W = TRACK_W + RTM_INDEX_W - SOVA_GROUP_LOG;
  localparam integer GROUP_DELTA_W = (1 << SOVA_GROUP_LOG) * SOVA_STATES * SOVA_DELTA_W;
  localparam integer STEP_INFO_W = SOVA_STATES + Y_W + SOVA_FLAG_W;
  localparam integer GROUP_INFO_W = (1 << SOVA_GROUP_LOG) * STEP_INFO_W;
  localparam integer DECISION_W = 1 + REL_W + Y_W + SOVA_FLAG_W;
  localparam integer GROUP_DECISION_W = (1 << SOVA_GROUP_LOG) * DECISION_W;

  input wire clk;
  input wire rst_n;
  input wire acs_valid;
  input wire [SLOT_W-1:0] acs_track;
  input wire [SOVA_STATES-1:0] acs_dec;
  input wire [SOVA_STATES*SOVA_DELTA_W-1:0] acs_delta;
  input wire [Y_W-1:0] acs_y;
  input wire [FLAG_W-1:0] acs_flags;
  input wire [SOVA_STATE_W-1:0] acs_best;
  input wire acs_restart;
  output wire sova_valid;
  output wire [SLOT_W-1:0] sova_track;
  output wire sova_bit;
  output wire [REL_W-1:0] sova_rel;
  output wire [Y_W-1:0] sova_y;
  output wire [FLAG_W-1:0] sova_flags;

  integer slot;

  // The front half sets acs_restart on the word of a restarting slot.
  wire sova_restart_s0 = acs_restart;

  // Words of slots without a track are ignored, so that the narrower track
  // index of the memories never aliases them onto a real track.
  wire sova_track_used_s0 = ({1'b0, acs_track} < TPL[SLOT_W:0]);
  wire sova_step_valid_s0 = acs_valid && sova_track_used_s0;
  wire sova_restart_used_s0 = sova_restart_s0 && sova_track_used_s0;
  wire [TRACK_W-1:0] sova_track_s0 = acs_track[TRACK_W-1:0];

  // Step count ring. The count is the step number modulo 128 with a top bit
  // that stays set once the track has passed 127 steps.
  reg [COUNT_W-1:0] sova_count_ring_q[0:FRAME_LEN-1];
  wire [COUNT_W-1:0] sova_count_s0 = sova_restart_s0 ? {COUNT_W{1'b0}} : sova_count_ring_q[0];
  wire sova_wrapped_s0 = sova_count_s0[COUNT_W-1];
  wire [SOVA_STEP_W-1:0] sova_step_s0 = sova_count_s0[SOVA_STEP_W-1:0];
  wire [COUNT_W-1:0] sova_count_next = {sova_wrapped_s0 | (&sova_step_s0), sova_step_s0 + 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < FRAME_LEN; slot = slot + 1) begin
        sova_count_ring_q[slot] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < FRAME_LEN - 1; slot = slot + 1) begin
        sova_count_ring_q[slot] <= sova_count_ring_q[slot+1];
      end
      sova_count_ring_q[FRAME_LEN-1] <= sova_step_valid_s0 ? sova_count_next : sova_count_s0;
    end
  end

  // job raise and release request
  wire tbk_raise = sova_step_valid_s0 && (sova_count_s0 >= JOB_FIRST) &&
      (sova_step_s0[BLOCK_LOG-1:0] == JOB_PHASE);
  wire [GROUP_W-1:0] tbk_raise_group = sova_step_s0[SOVA_STEP_W-1:SOVA_GROUP_LOG];
  wire rtm_release = sova_step_valid_s0 && (sova_count_s0 >= RELEASE_FIRST);
  wire [RTM_INDEX_W-1:0] rtm_release_index = sova_step_s0[RTM_INDEX_W-1:0] - RELEASE_OFFSET;

  // Preamble end. The step that carries FLAG_PRE is kept per track until its
  // decision is released, SOVA_RELEASE_LAG steps later, which is less than the
  // 128 steps of the count, so the compare is never ambiguous.
  reg [SOVA_STEP_W:0] sova_pre_ring_q[0:FRAME_LEN-1];
  wire [SOVA_STEP_W:0] sova_pre_s0 = sova_restart_s0 ? {(SOVA_STEP_W + 1) {1'b0}} : sova_pre_ring_q[0];
  wire sova_pre_pend_s0 = sova_pre_s0[SOVA_STEP_W];
  wire [SOVA_STEP_W-1:0] sova_pre_step_s0 = sova_pre_s0[SOVA_STEP_W-1:0];
  wire [SOVA_STEP_W-1:0] sova_release_step_s0 = sova_step_s0 - RELEASE_STEP;
  wire sova_pre_hit_s0 = sova_pre_pend_s0 && sova_pre_step_s0 == sova_release_step_s0;
  reg [SOVA_STEP_W:0] sova_pre_next_s0;

  always @(*) begin
    sova_pre_next_s0 = sova_pre_s0;
    if (sova_step_valid_s0 && acs_flags[FLAG_PRE]) begin
      sova_pre_next_s0 = {1'b1, sova_step_s0};
    end else if (rtm_release && sova_pre_hit_s0) begin
      sova_pre_next_s0 = {(SOVA_STEP_W + 1) {1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < FRAME_LEN; slot = slot + 1) begin
        sova_pre_ring_q[slot] <= {(SOVA_STEP_W + 1) {1'b0}};
      end
    end else begin
      for (slot = 0; slot < FRAME_LEN - 1; slot = slot + 1) begin
        sova_pre_ring_q[slot] <= sova_pre_ring_q[slot+1];
      end
      sova_pre_ring_q[FRAME_LEN-1] <= sova_pre_next_s0;
    end
  end

  // survivor memory
  wire surv_rd_en;
  wire [SURV_ROW_W-1:0] surv_rd_row;
  wire [GROUP_DELTA_W-1:0] surv_rd_delta;
  wire [GROUP_INFO_W-1:0] surv_rd_info;

  rft_sova_surv #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_surv (
      .clk(clk),
      .surv_wr_en(sova_step_valid_s0),
      .surv_wr_track(sova_track_s0),
      .surv_wr_step(sova_step_s0),
      .acs_dec(acs_dec),
      .acs_delta(acs_delta),
      .acs_y(acs_y),
      .acs_flags(acs_flags[SOVA_FLAG_W-1:0]),
      .surv_rd_en(surv_rd_en),
      .surv_rd_row(surv_rd_row),
      .surv_rd_delta(surv_rd_delta),
      .surv_rd_info(surv_rd_info)
  );

  // traceback engine
  wire                        rtm_wr_en;
  wire [       RTM_ROW_W-1:0] rtm_wr_row;
  wire [GROUP_DECISION_W-1:0] rtm_wr_data;

  rft_sova_tbk #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_tbk (
      .clk(clk),
      .rst_n(rst_n),
      .tbk_raise(tbk_raise),
      .tbk_raise_track(sova_track_s0),
      .tbk_raise_best(acs_best),
      .tbk_raise_group(tbk_raise_group),
      .tbk_kill(sova_restart_used_s0),
      .tbk_kill_track(sova_track_s0),
      .surv_rd_en(surv_rd_en),
      .surv_rd_row(surv_rd_row),
      .surv_rd_delta(surv_rd_delta),
      .surv_rd_info(surv_rd_info),
      .rtm_wr_en(rtm_wr_en),
      .rtm_wr_row(rtm_wr_row),
      .rtm_wr_data(rtm_wr_data)
  );

  // retiming buffer and output word
  rft_sova_retime #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_retime (
      .clk(clk),
      .rst_n(rst_n),
      .rtm_wr_en(rtm_wr_en),
      .rtm_wr_row(rtm_wr_row),
      .rtm_wr_data(rtm_wr_data),
      .rtm_release(rtm_release),
      .rtm_slot(acs_track),
      .rtm_release_index(rtm_release_index),
      .rtm_release_pre(sova_pre_hit_s0),
      .sova_valid(sova_valid),
      .sova_track(sova_track),
      .sova_bit(sova_bit),
      .sova_rel(sova_rel),
      .sova_y(sova_y),
      .sova_flags(sova_flags)
  );

endmodule

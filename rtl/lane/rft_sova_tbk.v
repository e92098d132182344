// Traceback engine with reliabilities, shared by the tracks of a lane. A job
// reads 20 groups of four steps, newest first, one group per cycle: the first
// eight only merge the path, and from then on every step of the path starts a
// competitor tracer that follows its own survivors for 16 steps. The oldest
// eight groups leave as decisions with reliabilities, the smallest Δ among
// the competitors that decide a bit the other way.
module rft_sova_tbk #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    tbk_raise,
    tbk_raise_track,
    tbk_raise_best,
    tbk_raise_group,
    tbk_kill,
    tbk_kill_track,
    surv_rd_en,
    surv_rd_row,
    surv_rd_delta,
    surv_rd_info,
    rtm_wr_en,
    rtm_wr_row,
    rtm_wr_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer TRACK_W = $clog2(TPL);
  localparam [SOVA_DELTA_W-1:0] DELTA_MAX = {SOVA_DELTA_W{1'b1}};

  // groups of four steps
  localparam integer GROUP_STEPS = 1 << SOVA_GROUP_LOG;
  localparam integer GROUP_W = SOVA_STEP_W - SOVA_GROUP_LOG;
  localparam integer STEP_DELTA_W = SOVA_STATES * SOVA_DELTA_W;
  localparam integer STEP_INFO_W = SOVA_STATES + Y_W + SOVA_FLAG_W;
  localparam integer GROUP_DEC_W = GROUP_STEPS * SOVA_STATES;

  // job shape: merge depth 32, window 16, block 32
  localparam integer MERGE_GROUPS = 8;
  localparam integer WINDOW_GROUPS = 4;
  localparam integer BLOCK_GROUPS = 8;
  localparam integer JOB_GROUPS = MERGE_GROUPS + WINDOW_GROUPS + BLOCK_GROUPS;
  localparam integer INDEX_W = 5;
  localparam integer FIRST_OUT = MERGE_GROUPS + WINDOW_GROUPS;
  localparam [INDEX_W-1:0] INDEX_LAST = JOB_GROUPS[INDEX_W-1:0] - 1'b1;
  localparam [INDEX_W-1:0] INDEX_FIRST_OUT = FIRST_OUT[INDEX_W-1:0];

  // competitors, four ages of four
  localparam integer AGES = WINDOW_GROUPS;
  localparam integer COMPS = AGES * GROUP_STEPS;

  // memories
  localparam integer SURV_ROW_W = TRACK_W + GROUP_W;
  localparam integer RTM_GROUP_W = 4;
  localparam integer RTM_ROW_W = TRACK_W + RTM_GROUP_W;
  localparam integer DECISION_W = 1 + REL_W + Y_W + SOVA_FLAG_W;

  input wire clk;
  input wire rst_n;
  input wire tbk_raise;
  input wire [TRACK_W-1:0] tbk_raise_track;
  input wire [SOVA_STATE_W-1:0] tbk_raise_best;
  input wire [GROUP_W-1:0] tbk_raise_group;
  input wire tbk_kill;
  input wire [TRACK_W-1:0] tbk_kill_track;
  output wire surv_rd_en;
  output wire [SURV_ROW_W-1:0] surv_rd_row;
  input wire [GROUP_STEPS*STEP_DELTA_W-1:0] surv_rd_delta;
  input wire [GROUP_STEPS*STEP_INFO_W-1:0] surv_rd_info;
  output wire rtm_wr_en;
  output wire [RTM_ROW_W-1:0] rtm_wr_row;
  output reg [GROUP_STEPS*DECISION_W-1:0] rtm_wr_data;

  integer track;
  integer offset;
  integer comp;
  integer step;

  // One step back through a decision word
  function [SOVA_STATE_W-1:0] step_back;
    input [SOVA_STATE_W-1:0] state;
    input [SOVA_STATES-1:0] dec;
    begin
      step_back = {state[SOVA_STATE_W-2:0], dec[state]};
    end
  endfunction

  // From a state inside the group down to the top of the next group, through
  // the decision words of the group's lowest `steps` steps
  function [SOVA_STATE_W-1:0] follow;
    input [SOVA_STATE_W-1:0] state;
    input [GROUP_DEC_W-1:0] decs;
    input integer steps;
    integer level;
    begin
      follow = state;
      for (level = GROUP_STEPS - 1; level >= 0; level = level - 1) begin
        if (level < steps) begin
          follow = step_back(follow, decs[level*SOVA_STATES+:SOVA_STATES]);
        end
      end
    end
  endfunction

  function [SOVA_DELTA_W-1:0] min2;
    input [SOVA_DELTA_W-1:0] a;
    input [SOVA_DELTA_W-1:0] b;
    begin
      min2 = (b < a) ? b : a;
    end
  endfunction

  // Balanced tree of 4-bit minimum over the 16 candidates
  function [SOVA_DELTA_W-1:0] min16;
    input [COMPS*SOVA_DELTA_W-1:0] cands;
    reg [COMPS*SOVA_DELTA_W/2-1:0] level1;
    reg [COMPS*SOVA_DELTA_W/4-1:0] level2;
    reg [COMPS*SOVA_DELTA_W/8-1:0] level3;
    integer k;
    begin
      for (k = 0; k < COMPS / 2; k = k + 1) begin
        level1[k*SOVA_DELTA_W+:SOVA_DELTA_W] =
            min2(cands[2*k*SOVA_DELTA_W+:SOVA_DELTA_W], cands[(2*k+1)*SOVA_DELTA_W+:SOVA_DELTA_W]);
      end
      for (k = 0; k < COMPS / 4; k = k + 1) begin
        level2[k*SOVA_DELTA_W+:SOVA_DELTA_W] = min2(level1[2*k*SOVA_DELTA_W+:SOVA_DELTA_W],
                                                    level1[(2*k+1)*SOVA_DELTA_W+:SOVA_DELTA_W]);
      end
      for (k = 0; k < COMPS / 8; k = k + 1) begin
        level3[k*SOVA_DELTA_W+:SOVA_DELTA_W] = min2(level2[2*k*SOVA_DELTA_W+:SOVA_DELTA_W],
                                                    level2[(2*k+1)*SOVA_DELTA_W+:SOVA_DELTA_W]);
      end
      min16 = min2(level3[0+:SOVA_DELTA_W], level3[SOVA_DELTA_W+:SOVA_DELTA_W]);
    end
  endfunction

  // kill of a restarting track
  reg [TPL-1:0] tbk_kill_vec;

  always @(*) begin
    for (track = 0; track < TPL; track = track + 1) begin
      tbk_kill_vec[track] = tbk_kill && (tbk_kill_track == track[TRACK_W-1:0]);
    end
  end

  // Job requests, one per track. A track raises at most one job per 128
  // cycles and a job leaves the engine within 84, so a request never meets
  // an older one of its track.
  reg  [         TPL-1:0] tbk_req_q;
  reg  [SOVA_STATE_W-1:0] tbk_req_best_q                           [0:TPL-1];
  reg  [     GROUP_W-1:0] tbk_req_group_q                          [0:TPL-1];
  wire [         TPL-1:0] tbk_req_live = tbk_req_q & ~tbk_kill_vec;

  // round-robin pick after the track served last
  reg  [     TRACK_W-1:0] tbk_last_q;
  reg                     tbk_grant_found;
  reg  [     TRACK_W-1:0] tbk_grant_track;
  reg  [       TRACK_W:0] tbk_candidate;

  always @(*) begin
    tbk_grant_found = 1'b0;
    tbk_grant_track = {TRACK_W{1'b0}};
    for (offset = TPL; offset >= 1; offset = offset - 1) begin
      tbk_candidate = {1'b0, tbk_last_q} + offset[TRACK_W:0];
      if (tbk_candidate >= TPL[TRACK_W:0]) begin
        tbk_candidate = tbk_candidate - TPL[TRACK_W:0];
      end
      if (tbk_req_live[tbk_candidate[TRACK_W-1:0]]) begin
        tbk_grant_found = 1'b1;
        tbk_grant_track = tbk_candidate[TRACK_W-1:0];
      end
    end
  end

  // read stage s0, the job register
  reg tbk_busy_s0;
  reg [TRACK_W-1:0] tbk_track_s0;
  reg [INDEX_W-1:0] tbk_index_s0;
  reg [GROUP_W-1:0] tbk_group_s0;
  reg [SOVA_STATE_W-1:0] tbk_best_s0;

  wire tbk_killed_s0 = tbk_busy_s0 && tbk_kill && (tbk_kill_track == tbk_track_s0);
  wire tbk_free_s0 = !tbk_busy_s0 || (tbk_index_s0 == INDEX_LAST) || tbk_killed_s0;
  wire tbk_load = tbk_free_s0 && tbk_grant_found;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbk_req_q  <= {TPL{1'b0}};
      tbk_last_q <= {TRACK_W{1'b0}};
      for (track = 0; track < TPL; track = track + 1) begin
        tbk_req_best_q[track]  <= {SOVA_STATE_W{1'b0}};
        tbk_req_group_q[track] <= {GROUP_W{1'b0}};
      end
    end else begin
      for (track = 0; track < TPL; track = track + 1) begin
        if (tbk_raise && (tbk_raise_track == track[TRACK_W-1:0])) begin
          tbk_req_q[track] <= 1'b1;
          tbk_req_best_q[track] <= tbk_raise_best;
          tbk_req_group_q[track] <= tbk_raise_group;
        end else if (tbk_kill_vec[track] || (tbk_load && (tbk_grant_track == track[TRACK_W-1:0]))) begin
          tbk_req_q[track] <= 1'b0;
        end
      end
      if (tbk_load) begin
        tbk_last_q <= tbk_grant_track;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbk_busy_s0  <= 1'b0;
      tbk_track_s0 <= {TRACK_W{1'b0}};
      tbk_index_s0 <= {INDEX_W{1'b0}};
      tbk_group_s0 <= {GROUP_W{1'b0}};
      tbk_best_s0  <= {SOVA_STATE_W{1'b0}};
    end else if (tbk_load) begin
      tbk_busy_s0  <= 1'b1;
      tbk_track_s0 <= tbk_grant_track;
      tbk_index_s0 <= {INDEX_W{1'b0}};
      tbk_group_s0 <= tbk_req_group_q[tbk_grant_track];
      tbk_best_s0  <= tbk_req_best_q[tbk_grant_track];
    end else if (tbk_free_s0) begin
      tbk_busy_s0 <= 1'b0;
    end else begin
      tbk_index_s0 <= tbk_index_s0 + 1'b1;
      tbk_group_s0 <= tbk_group_s0 - 1'b1;
    end
  end

  assign surv_rd_en  = tbk_busy_s0;
  assign surv_rd_row = {tbk_track_s0, tbk_group_s0};

  // trace stage s1, with the group's row at the memory outputs
  reg                    tbk_valid_s1;
  reg [     TRACK_W-1:0] tbk_track_s1;
  reg [     INDEX_W-1:0] tbk_index_s1;
  reg [ RTM_GROUP_W-1:0] tbk_group_s1;
  reg [SOVA_STATE_W-1:0] tbk_best_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbk_valid_s1 <= 1'b0;
      tbk_track_s1 <= {TRACK_W{1'b0}};
      tbk_index_s1 <= {INDEX_W{1'b0}};
      tbk_group_s1 <= {RTM_GROUP_W{1'b0}};
      tbk_best_s1  <= {SOVA_STATE_W{1'b0}};
    end else begin
      tbk_valid_s1 <= tbk_busy_s0 && !tbk_killed_s0;
      tbk_track_s1 <= tbk_track_s0;
      tbk_index_s1 <= tbk_index_s0;
      tbk_group_s1 <= tbk_group_s0[RTM_GROUP_W-1:0];
      tbk_best_s1  <= tbk_best_s0;
    end
  end

  // decision words, Δ, y and flags of the group's steps, lowest step first
  reg [GROUP_DEC_W-1:0] tbk_decs_s1;
  reg [STEP_DELTA_W-1:0] tbk_deltas_s1[0:GROUP_STEPS-1];
  reg [Y_W-1:0] tbk_y_s1[0:GROUP_STEPS-1];
  reg [SOVA_FLAG_W-1:0] tbk_flags_s1[0:GROUP_STEPS-1];

  always @(*) begin
    for (step = 0; step < GROUP_STEPS; step = step + 1) begin
      tbk_decs_s1[step*SOVA_STATES+:SOVA_STATES] = surv_rd_info[step*STEP_INFO_W+:SOVA_STATES];
      tbk_y_s1[step] = surv_rd_info[step*STEP_INFO_W+SOVA_STATES+:Y_W];
      tbk_flags_s1[step] = surv_rd_info[step*STEP_INFO_W+SOVA_STATES+Y_W+:SOVA_FLAG_W];
      tbk_deltas_s1[step] = surv_rd_delta[step*STEP_DELTA_W+:STEP_DELTA_W];
    end
  end

  // Tracers are held as their state at the top of the group being read, and
  // that state is also their four decided bits of the group. Competitors are
  // started in every group, and those of the merge groups age out before the
  // first group that leaves.
  reg [SOVA_STATE_W-1:0] tbk_path_q;
  reg [SOVA_STATE_W-1:0] tbk_comp_state_q[0:COMPS-1];
  reg [SOVA_DELTA_W-1:0] tbk_comp_delta_q[0:COMPS-1];

  wire [SOVA_STATE_W-1:0] tbk_path_top_s1 = (tbk_index_s1 == {INDEX_W{1'b0}}) ? tbk_best_s1 : tbk_path_q;

  // path through the group and the competitors that it starts
  reg [SOVA_STATE_W-1:0] tbk_path_at_s1[0:GROUP_STEPS-1];
  reg [SOVA_STATE_W-1:0] tbk_path_next_s1;
  reg [SOVA_STATE_W-1:0] tbk_new_state_s1[0:GROUP_STEPS-1];
  reg [SOVA_DELTA_W-1:0] tbk_new_delta_s1[0:GROUP_STEPS-1];
  reg [SOVA_STATE_W-1:0] tbk_start_s1;

  always @(*) begin
    tbk_path_at_s1[GROUP_STEPS-1] = tbk_path_top_s1;
    for (step = GROUP_STEPS - 1; step > 0; step = step - 1) begin
      tbk_path_at_s1[step-1] =
          step_back(tbk_path_at_s1[step], tbk_decs_s1[step*SOVA_STATES+:SOVA_STATES]);
    end
    tbk_path_next_s1 = step_back(tbk_path_at_s1[0], tbk_decs_s1[0+:SOVA_STATES]);

    for (step = 0; step < GROUP_STEPS; step = step + 1) begin
      tbk_start_s1 = step_back(tbk_path_at_s1[step], ~tbk_decs_s1[step*SOVA_STATES+:SOVA_STATES]);
      tbk_new_state_s1[step] = follow(tbk_start_s1, tbk_decs_s1, step);
      tbk_new_delta_s1[step] = tbk_deltas_s1[step][tbk_path_at_s1[step]*SOVA_DELTA_W+:SOVA_DELTA_W];
    end
  end

  always @(posedge clk) begin
    if (tbk_valid_s1) begin
      tbk_path_q <= tbk_path_next_s1;
      for (comp = 0; comp < COMPS; comp = comp + 1) begin
        if (comp < GROUP_STEPS) begin
          tbk_comp_state_q[comp] <= tbk_new_state_s1[comp];
          tbk_comp_delta_q[comp] <= tbk_new_delta_s1[comp];
        end else begin
          tbk_comp_state_q[comp] <= follow(
              tbk_comp_state_q[comp-GROUP_STEPS], tbk_decs_s1, GROUP_STEPS
          );
          tbk_comp_delta_q[comp] <= tbk_comp_delta_q[comp-GROUP_STEPS];
        end
      end
    end
  end

  // Reliabilities of the group. Competitor 4a + r was started at step r of
  // the group a + 1 above, and in its last group it covers only the steps at
  // or above r.
  reg [COMPS*SOVA_DELTA_W-1:0] tbk_cands_s1;
  reg [GROUP_STEPS*DECISION_W-1:0] tbk_word_s1;

  always @(*) begin
    for (step = 0; step < GROUP_STEPS; step = step + 1) begin
      for (comp = 0; comp < COMPS; comp = comp + 1) begin
        if ((comp < COMPS - GROUP_STEPS || comp % GROUP_STEPS <= step) &&
            (tbk_comp_state_q[comp][step] != tbk_path_top_s1[step])) begin
          tbk_cands_s1[comp*SOVA_DELTA_W+:SOVA_DELTA_W] = tbk_comp_delta_q[comp];
        end else begin
          tbk_cands_s1[comp*SOVA_DELTA_W+:SOVA_DELTA_W] = DELTA_MAX;
        end
      end
      tbk_word_s1[step*DECISION_W+:DECISION_W] = {
        tbk_flags_s1[step], tbk_y_s1[step], min16(tbk_cands_s1), tbk_path_top_s1[step]
      };
    end
  end

  // write stage s2
  reg                    tbk_wr_en_s2;
  reg  [    TRACK_W-1:0] tbk_track_s2;
  reg  [RTM_GROUP_W-1:0] tbk_group_s2;

  wire                   tbk_killed_s1 = tbk_kill && (tbk_kill_track == tbk_track_s1);
  wire                   tbk_killed_s2 = tbk_kill && (tbk_kill_track == tbk_track_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbk_wr_en_s2 <= 1'b0;
      tbk_track_s2 <= {TRACK_W{1'b0}};
      tbk_group_s2 <= {RTM_GROUP_W{1'b0}};
    end else begin
      tbk_wr_en_s2 <= tbk_valid_s1 && (tbk_index_s1 >= INDEX_FIRST_OUT) && !tbk_killed_s1;
      tbk_track_s2 <= tbk_track_s1;
      tbk_group_s2 <= tbk_group_s1;
    end
  end

  always @(posedge clk) begin
    if (tbk_valid_s1) begin
      rtm_wr_data <= tbk_word_s1;
    end
  end

  assign rtm_wr_en  = tbk_wr_en_s2 && !tbk_killed_s2;
  assign rtm_wr_row = {tbk_track_s2, tbk_group_s2};

endmodule

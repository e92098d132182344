// Output retiming buffer of the detector: 64 decisions per track, four to a
// row, written by the traceback engine and read one decision at a time in the
// track's slot. The output word follows its release request by two cycles.
module rft_sova_retime #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    rtm_wr_en,
    rtm_wr_row,
    rtm_wr_data,
    rtm_release,
    rtm_slot,
    rtm_release_index,
    rtm_release_pre,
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
  localparam integer GROUP_STEPS = 1 << SOVA_GROUP_LOG;
  localparam integer RTM_INDEX_W = 6;
  localparam integer RTM_GROUP_W = RTM_INDEX_W - SOVA_GROUP_LOG;
  localparam integer RTM_DEPTH = TPL * (1 << RTM_GROUP_W);
  localparam integer RTM_ROW_W = TRACK_W + RTM_GROUP_W;
  localparam integer DECISION_W = 1 + REL_W + Y_W + SOVA_FLAG_W;
  localparam integer RTM_WIDTH = GROUP_STEPS * DECISION_W;

  // decision field positions
  localparam integer FIELD_BIT = 0;
  localparam integer FIELD_REL = 1;
  localparam integer FIELD_Y = FIELD_REL + REL_W;
  localparam integer FIELD_FLAGS = FIELD_Y + Y_W;

  input wire clk;
  input wire rst_n;
  input wire rtm_wr_en;
  input wire [RTM_ROW_W-1:0] rtm_wr_row;
  input wire [RTM_WIDTH-1:0] rtm_wr_data;
  input wire rtm_release;
  input wire [SLOT_W-1:0] rtm_slot;
  input wire [RTM_INDEX_W-1:0] rtm_release_index;
  input wire rtm_release_pre;
  output reg sova_valid;
  output reg [SLOT_W-1:0] sova_track;
  output reg sova_bit;
  output reg [REL_W-1:0] sova_rel;
  output reg [Y_W-1:0] sova_y;
  output reg [FLAG_W-1:0] sova_flags;

  // read request, stage s0
  wire [RTM_ROW_W-1:0] rtm_rd_row_s0 = {
    rtm_slot[TRACK_W-1:0], rtm_release_index[RTM_INDEX_W-1:SOVA_GROUP_LOG]
  };

  // The buffer is exactly 4,096 bits at four tracks, where the wrapper would
  // use flops, so it asks for the register-file macro.
  wire [RTM_WIDTH-1:0] rtm_rd_data_s1;

  rft_ram_1r1w #(
      .DEPTH(RTM_DEPTH),
      .WIDTH(RTM_WIDTH),
      .FORCE_MACRO(1)
  ) u_buffer (
      .clk(clk),
      .wr_en(rtm_wr_en),
      .wr_addr(rtm_wr_row),
      .wr_data(rtm_wr_data),
      .rd_en(rtm_release),
      .rd_addr(rtm_rd_row_s0),
      .rd_data(rtm_rd_data_s1)
  );

  // stage s1, the row at the buffer output
  reg                      rtm_valid_s1;
  reg [        SLOT_W-1:0] rtm_track_s1;
  reg [SOVA_GROUP_LOG-1:0] rtm_lane_s1;
  reg                      rtm_pre_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtm_valid_s1 <= 1'b0;
      rtm_track_s1 <= {SLOT_W{1'b0}};
      rtm_lane_s1  <= {SOVA_GROUP_LOG{1'b0}};
      rtm_pre_s1   <= 1'b0;
    end else begin
      rtm_valid_s1 <= rtm_release;
      rtm_track_s1 <= rtm_slot;
      rtm_lane_s1  <= rtm_release_index[SOVA_GROUP_LOG-1:0];
      rtm_pre_s1   <= rtm_release && rtm_release_pre;
    end
  end

  wire [DECISION_W-1:0] rtm_decision_s1 = rtm_rd_data_s1[rtm_lane_s1*DECISION_W+:DECISION_W];

  // output word, fields zero without a decision
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sova_valid <= 1'b0;
      sova_track <= {SLOT_W{1'b0}};
      sova_bit   <= 1'b0;
      sova_rel   <= {REL_W{1'b0}};
      sova_y     <= {Y_W{1'b0}};
      sova_flags <= {FLAG_W{1'b0}};
    end else begin
      sova_valid <= rtm_valid_s1;
      sova_track <= rtm_track_s1;
      if (rtm_valid_s1) begin
        sova_bit   <= rtm_decision_s1[FIELD_BIT];
        sova_rel   <= rtm_decision_s1[FIELD_REL+:REL_W];
        sova_y     <= rtm_decision_s1[FIELD_Y+:Y_W];
        sova_flags <= {rtm_pre_s1, rtm_decision_s1[FIELD_FLAGS+:SOVA_FLAG_W]};
      end else begin
        sova_bit   <= 1'b0;
        sova_rel   <= {REL_W{1'b0}};
        sova_y     <= {Y_W{1'b0}};
        sova_flags <= {FLAG_W{1'b0}};
      end
    end
  end

endmodule

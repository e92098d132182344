// Second-order timing loop state of every track: the frequency register and
// the two cycle-slip tests. The state lives in a ring of four registers that
// runs beside the NCO ring, so a track's loop state meets its word in stage 1,
// where the frequency register is updated and the proportional term goes to
// the NCO. Stage 2 closes the slip tests and stage 3 hands a slip to the NCO.
module rft_itr_loop (
    clk,
    rst_n,
    itr_go_s1,
    itr_restart_s1,
    itr_loop_en_s1,
    itr_hold_s1,
    itr_period_s1,
    itr_win_s1,
    itr_bound_s1,
    itr_err_on_s1,
    itr_err_frozen_s1,
    itr_err_p_s1,
    itr_err_i_s1,
    itr_period_use_s1,
    itr_loop_on_s1,
    itr_loop_slip_s3
);

  `include "rft_defs.vh"
  `include "rft_regmap.vh"

  localparam integer FREQ_EXT = 8;
  localparam integer FREQ_W = PERIOD_W + FREQ_EXT;
  localparam integer LOOP_P_W = PERIOD_FRAC;
  localparam integer LOOP_I_W = FREQ_W + 2;
  localparam integer FREQ_SUM_W = LOOP_I_W + 1;
  localparam integer SUM_W = PERIOD_W;
  localparam integer COUNT_W = 16;
  localparam integer DRIFT_W = 16;

  // frequency register range, the legal TRK_BIT_PERIOD range
  localparam [FREQ_SUM_W-1:0] FREQ_MIN = {{(FREQ_SUM_W - FREQ_W) {1'b0}}, 24'h2028F6, 8'h00};
  localparam [FREQ_SUM_W-1:0] FREQ_MAX = {{(FREQ_SUM_W - FREQ_W) {1'b0}}, 24'hA00000, 8'h00};
  localparam [SUM_W:0] SUM_MAX = {2'b00, {(SUM_W - 1) {1'b1}}};
  localparam [SUM_W:0] SUM_MIN = {2'b11, {(SUM_W - 1) {1'b0}}};
  localparam [DRIFT_W:0] DRIFT_MAX = {1'b0, {DRIFT_W{1'b1}}};

  input wire clk;
  input wire rst_n;
  input wire itr_go_s1;
  input wire itr_restart_s1;
  input wire itr_loop_en_s1;
  input wire itr_hold_s1;
  input wire [PERIOD_W-1:0] itr_period_s1;
  input wire [ITR_SLIP_WIN_W-1:0] itr_win_s1;
  input wire [ITR_SLIP_BOUND_W-1:0] itr_bound_s1;
  input wire itr_err_on_s1;
  input wire itr_err_frozen_s1;
  input wire [LOOP_P_W-1:0] itr_err_p_s1;
  input wire [LOOP_I_W-1:0] itr_err_i_s1;
  output wire [PERIOD_W-1:0] itr_period_use_s1;
  output wire itr_loop_on_s1;
  output reg itr_loop_slip_s3;

  // ring stages
  reg [FREQ_W-1:0] itr_freq_r1;
  reg [FREQ_W-1:0] itr_freq_r2;
  reg [FREQ_W-1:0] itr_freq_r3;
  reg [FREQ_W-1:0] itr_freq_r4;
  reg [SUM_W-1:0] itr_sum_r1;
  reg [SUM_W-1:0] itr_sum_r2;
  reg [SUM_W-1:0] itr_sum_r3;
  reg [SUM_W-1:0] itr_sum_r4;
  reg [COUNT_W-1:0] itr_count_r1;
  reg [COUNT_W-1:0] itr_count_r2;
  reg [COUNT_W-1:0] itr_count_r3;
  reg [COUNT_W-1:0] itr_count_r4;
  reg [DRIFT_W-1:0] itr_drift_r1;
  reg [DRIFT_W-1:0] itr_drift_r2;
  reg [DRIFT_W-1:0] itr_drift_r3;
  reg [DRIFT_W-1:0] itr_drift_r4;

  // stage 2 word
  reg itr_act_r2;
  reg itr_frozen_r2;
  reg itr_win_on_r2;
  reg [ITR_SLIP_WIN_W-1:0] itr_win_r2;
  reg [PERIOD_W-1:0] itr_half_r2;

  // stage 1: period of the frame, proportional term, integral term
  wire itr_use_loop_s1 = itr_loop_en_s1 & ~itr_restart_s1;
  wire itr_load_s1 = itr_go_s1 & ~itr_use_loop_s1;
  wire itr_act_s1 = itr_go_s1 & itr_use_loop_s1 & itr_err_on_s1 & ~itr_hold_s1;
  wire itr_track_s1 = itr_act_s1 & ~itr_err_frozen_s1;
  wire itr_hold_word_s1 = itr_act_s1 & itr_err_frozen_s1;
  wire itr_win_on_s1 = |itr_win_s1;

  assign itr_period_use_s1 = itr_use_loop_s1 ? itr_freq_r1[FREQ_W-1:FREQ_EXT] : itr_period_s1;
  wire [LOOP_P_W-1:0] itr_loop_p_s1 = itr_track_s1 ? itr_err_p_s1 : {LOOP_P_W{1'b0}};
  assign itr_loop_on_s1 = itr_track_s1;

  wire [FREQ_SUM_W-1:0] itr_freq_sum_s1 = {{(FREQ_SUM_W - FREQ_W) {1'b0}}, itr_freq_r1} +
      {itr_err_i_s1[LOOP_I_W-1], itr_err_i_s1};
  wire itr_freq_low_s1 = itr_freq_sum_s1[FREQ_SUM_W-1] | (itr_freq_sum_s1 < FREQ_MIN);
  wire itr_freq_high_s1 = ~itr_freq_sum_s1[FREQ_SUM_W-1] & (itr_freq_sum_s1 > FREQ_MAX);

  reg [FREQ_W-1:0] itr_freq_next_s1;
  always @* begin
    if (itr_load_s1) itr_freq_next_s1 = {itr_period_s1, {FREQ_EXT{1'b0}}};
    else if (!itr_track_s1) itr_freq_next_s1 = itr_freq_r1;
    else if (itr_freq_low_s1) itr_freq_next_s1 = FREQ_MIN[FREQ_W-1:0];
    else if (itr_freq_high_s1) itr_freq_next_s1 = FREQ_MAX[FREQ_W-1:0];
    else itr_freq_next_s1 = itr_freq_sum_s1[FREQ_W-1:0];
  end

  // hold drift
  wire [DRIFT_W:0] itr_drift_sum_s1 = {1'b0, itr_drift_r1} +
      {{(DRIFT_W + 1 - ITR_SLIP_BOUND_W) {1'b0}}, itr_bound_s1};
  reg [DRIFT_W-1:0] itr_drift_next_s1;
  always @* begin
    if (itr_load_s1 || itr_track_s1) itr_drift_next_s1 = {DRIFT_W{1'b0}};
    else if (!itr_hold_word_s1) itr_drift_next_s1 = itr_drift_r1;
    else if (itr_drift_sum_s1 > DRIFT_MAX) itr_drift_next_s1 = DRIFT_MAX[DRIFT_W-1:0];
    else itr_drift_next_s1 = itr_drift_sum_s1[DRIFT_W-1:0];
  end

  // window sum and count
  wire [SUM_W:0] itr_sum_add_s1 = {itr_sum_r1[SUM_W-1], itr_sum_r1} +
      {{(SUM_W + 1 - LOOP_P_W) {itr_loop_p_s1[LOOP_P_W-1]}}, itr_loop_p_s1};
  wire itr_sum_high_s1 = ~itr_sum_add_s1[SUM_W] & itr_sum_add_s1[SUM_W-1];
  wire itr_sum_low_s1 = itr_sum_add_s1[SUM_W] & ~itr_sum_add_s1[SUM_W-1];
  wire itr_win_step_s1 = itr_act_s1 & itr_win_on_s1;

  reg [SUM_W-1:0] itr_sum_next_s1;
  reg [COUNT_W-1:0] itr_count_next_s1;
  always @* begin
    if (itr_load_s1) begin
      itr_sum_next_s1   = {SUM_W{1'b0}};
      itr_count_next_s1 = {COUNT_W{1'b0}};
    end else if (!itr_win_step_s1) begin
      itr_sum_next_s1   = itr_sum_r1;
      itr_count_next_s1 = itr_count_r1;
    end else begin
      if (itr_sum_high_s1) itr_sum_next_s1 = SUM_MAX[SUM_W-1:0];
      else if (itr_sum_low_s1) itr_sum_next_s1 = SUM_MIN[SUM_W-1:0];
      else itr_sum_next_s1 = itr_sum_add_s1[SUM_W-1:0];
      itr_count_next_s1 = itr_count_r1 + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_freq_r2   <= {FREQ_W{1'b0}};
      itr_sum_r2    <= {SUM_W{1'b0}};
      itr_count_r2  <= {COUNT_W{1'b0}};
      itr_drift_r2  <= {DRIFT_W{1'b0}};
      itr_act_r2    <= 1'b0;
      itr_frozen_r2 <= 1'b0;
      itr_win_on_r2 <= 1'b0;
      itr_win_r2    <= {ITR_SLIP_WIN_W{1'b0}};
      itr_half_r2   <= {PERIOD_W{1'b0}};
    end else begin
      itr_freq_r2   <= itr_freq_next_s1;
      itr_sum_r2    <= itr_sum_next_s1;
      itr_count_r2  <= itr_count_next_s1;
      itr_drift_r2  <= itr_drift_next_s1;
      itr_act_r2    <= itr_act_s1;
      itr_frozen_r2 <= itr_err_frozen_s1;
      itr_win_on_r2 <= itr_win_on_s1;
      itr_win_r2    <= itr_win_s1;
      itr_half_r2   <= {1'b0, itr_period_use_s1[PERIOD_W-1:1]};
    end
  end

  // stage 2: slip tests
  wire [SUM_W-1:0] itr_half_neg_r2 = ~itr_half_r2 + 1'b1;
  wire itr_sum_over_s2 = ~itr_sum_r2[SUM_W-1] & (itr_sum_r2 >= itr_half_r2);
  wire itr_sum_under_s2 = itr_sum_r2[SUM_W-1] & ($signed(itr_sum_r2) <= $signed(itr_half_neg_r2));
  wire itr_win_slip_s2 = itr_act_r2 & itr_win_on_r2 & (itr_sum_over_s2 | itr_sum_under_s2);
  wire [COUNT_W-1:0] itr_win_len_s2 = {{(COUNT_W - 1) {1'b0}}, 1'b1} << itr_win_r2;
  wire itr_win_end_s2 = itr_act_r2 & itr_win_on_r2 & (itr_count_r2 == itr_win_len_s2);
  wire itr_hold_slip_s2 = itr_act_r2 & itr_frozen_r2 & itr_drift_r2[DRIFT_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_freq_r3 <= {FREQ_W{1'b0}};
      itr_sum_r3 <= {SUM_W{1'b0}};
      itr_count_r3 <= {COUNT_W{1'b0}};
      itr_drift_r3 <= {DRIFT_W{1'b0}};
      itr_loop_slip_s3 <= 1'b0;
    end else begin
      itr_freq_r3 <= itr_freq_r2;
      itr_sum_r3 <= (itr_win_slip_s2 | itr_win_end_s2) ? {SUM_W{1'b0}} : itr_sum_r2;
      itr_count_r3 <= (itr_win_slip_s2 | itr_win_end_s2) ? {COUNT_W{1'b0}} : itr_count_r2;
      itr_drift_r3 <= itr_hold_slip_s2 ? {DRIFT_W{1'b0}} : itr_drift_r2;
      itr_loop_slip_s3 <= itr_win_slip_s2 | itr_hold_slip_s2;
    end
  end

  // stages 3 and 4 close the ring
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_freq_r4  <= {FREQ_W{1'b0}};
      itr_sum_r4   <= {SUM_W{1'b0}};
      itr_count_r4 <= {COUNT_W{1'b0}};
      itr_drift_r4 <= {DRIFT_W{1'b0}};
      itr_freq_r1  <= {FREQ_W{1'b0}};
      itr_sum_r1   <= {SUM_W{1'b0}};
      itr_count_r1 <= {COUNT_W{1'b0}};
      itr_drift_r1 <= {DRIFT_W{1'b0}};
    end else begin
      itr_freq_r4  <= itr_freq_r3;
      itr_sum_r4   <= itr_sum_r3;
      itr_count_r4 <= itr_count_r3;
      itr_drift_r4 <= itr_drift_r3;
      itr_freq_r1  <= itr_freq_r4;
      itr_sum_r1   <= itr_sum_r4;
      itr_count_r1 <= itr_count_r4;
      itr_drift_r1 <= itr_drift_r4;
    end
  end

endmodule

// Interpolated timing recovery of one lane. Each track's NCO keeps the time of
// its next strobe in samples, and a cubic Farrow interpolator shared by the
// lane's tracks turns the track's last samples into at most one interpolant
// per frame. The output word of an input word leaves eight cycles (two
// frames) later in the same slot.
module rft_itr #(
    parameter integer TRACKS_PER_LANE = 4
) (
    input wire clk,
    input wire rst_n,

    // gain words
    input wire       agc_valid,
    input wire [1:0] agc_track,
    input wire [9:0] agc_sample,
    input wire [3:0] agc_flags,

    // Only ENABLE, TRK_BIT_PERIOD bits 23:0 and TRK_START_PHASE bits 15:0 are
    // read. ITR_LOOP and ITR_SLIP belong to the timing loop, which is not
    // built yet.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [TRACKS_PER_LANE*32-1:0] lregs_trk_ctrl,
    input wire [TRACKS_PER_LANE*32-1:0] lregs_bit_period,
    input wire [TRACKS_PER_LANE*32-1:0] lregs_start_phase,
    input wire [TRACKS_PER_LANE*32-1:0] lregs_itr_loop,
    input wire [TRACKS_PER_LANE*32-1:0] lregs_itr_slip,
    /* verilator lint_on UNUSEDSIGNAL */

    // command pulses
    input wire [   TRACKS_PER_LANE-1:0] lregs_phase_load,
    input wire [   TRACKS_PER_LANE-1:0] lregs_phase_step_valid,
    input wire [TRACKS_PER_LANE*16-1:0] lregs_phase_step,

    // interpolant words
    output reg        itr_valid,
    output reg [ 1:0] itr_track,
    output reg [ 9:0] itr_sample,
    output reg [ 3:0] itr_flags,
    output reg [15:0] itr_event,
    output reg [ 1:0] itr_event_track
);

  `include "rft_defs.vh"

  // Slot of the output word in cycle 0: the output is nine cycles behind the
  // front end's output, which carries slot 0 in cycle 0.
  localparam [SLOT_W-1:0] ITR_SLOT_RESET = 2'd3;
  `include "rft_regmap.vh"

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer REG_W = 32;
  localparam integer MU_W = 12;
  localparam integer HIST_W = 5 * X_W;
  localparam integer STEP_FRAC = 14;
  localparam integer ADJ_W = PHASE_W + PERIOD_FRAC - STEP_FRAC;
  localparam [EVT_W-1:0] EVT_SLIP_BIT = {{(EVT_W - 1) {1'b0}}, 1'b1} << EVT_SLIP;

  integer trk;
  genvar slot;

  // stage 0: the word's register images
  wire [     TPL-1:0] itr_sel_s0;
  reg                 itr_enable_s0;
  reg  [PERIOD_W-1:0] itr_period_s0;
  reg  [ PHASE_W-1:0] itr_start_s0;

  generate
    for (slot = 0; slot < TPL; slot = slot + 1) begin : g_sel
      localparam [SLOT_W-1:0] SLOT_ID = slot;
      assign itr_sel_s0[slot] = agc_track == SLOT_ID;
    end
  endgenerate

  always @* begin
    itr_enable_s0 = 1'b0;
    itr_period_s0 = {PERIOD_W{1'b0}};
    itr_start_s0  = {PHASE_W{1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      itr_enable_s0 = itr_enable_s0 | (itr_sel_s0[trk] & lregs_trk_ctrl[trk*REG_W+F_CTRL_ENABLE]);
      itr_period_s0 = itr_period_s0 |
          ({PERIOD_W{itr_sel_s0[trk]}} & lregs_bit_period[trk*REG_W+:PERIOD_W]);
      itr_start_s0 = itr_start_s0 |
          ({PHASE_W{itr_sel_s0[trk]}} & lregs_start_phase[trk*REG_W+:PHASE_W]);
    end
  end

  reg                itr_valid_s1;
  reg [     TPL-1:0] itr_sel_s1;
  reg                itr_enable_s1;
  reg [     X_W-1:0] itr_sample_s1;
  reg [  FLAG_W-1:0] itr_flags_s1;
  reg [PERIOD_W-1:0] itr_period_s1;
  reg [ PHASE_W-1:0] itr_start_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_valid_s1  <= 1'b0;
      itr_sel_s1    <= {TPL{1'b0}};
      itr_enable_s1 <= 1'b0;
    end else begin
      itr_valid_s1  <= agc_valid;
      itr_sel_s1    <= itr_sel_s0;
      itr_enable_s1 <= itr_enable_s0;
    end
  end

  always @(posedge clk) begin
    itr_sample_s1 <= agc_sample;
    itr_flags_s1  <= agc_flags;
    itr_period_s1 <= itr_period_s0;
    itr_start_s1  <= itr_start_s0;
  end

  // pending commands, taken by the track's word in stage 1
  reg  [        TPL-1:0] itr_load_pend;
  reg  [        TPL-1:0] itr_step_pend;
  reg  [TPL*PHASE_W-1:0] itr_step_val;

  // a disabled track discards its commands, an invalid word keeps them
  wire [        TPL-1:0] itr_take_s1 = itr_sel_s1 & {TPL{itr_valid_s1 | ~itr_enable_s1}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_load_pend <= {TPL{1'b0}};
      itr_step_pend <= {TPL{1'b0}};
    end else begin
      itr_load_pend <= lregs_phase_load | (itr_load_pend & ~itr_take_s1);
      itr_step_pend <= lregs_phase_step_valid | (itr_step_pend & ~itr_take_s1);
    end
  end

  generate
    for (slot = 0; slot < TPL; slot = slot + 1) begin : g_step
      always @(posedge clk) begin
        if (lregs_phase_step_valid[slot]) begin
          itr_step_val[slot*PHASE_W+:PHASE_W] <= lregs_phase_step[slot*PHASE_W+:PHASE_W];
        end
      end
    end
  endgenerate

  reg               itr_load_s1;
  reg               itr_step_on_s1;
  reg [PHASE_W-1:0] itr_step_s1;

  always @* begin
    itr_load_s1 = 1'b0;
    itr_step_on_s1 = 1'b0;
    itr_step_s1 = {PHASE_W{1'b0}};
    for (trk = 0; trk < TPL; trk = trk + 1) begin
      itr_load_s1 = itr_load_s1 | (itr_sel_s1[trk] & itr_load_pend[trk]);
      itr_step_on_s1 = itr_step_on_s1 | (itr_sel_s1[trk] & itr_step_pend[trk]);
      itr_step_s1 = itr_step_s1 | ({PHASE_W{itr_sel_s1[trk]}} & itr_step_val[trk*PHASE_W+:PHASE_W]);
    end
  end

  // Phase adjustment of the NCO in units of 2^-21 samples. The timing loop's
  // proportional term will add here, and its integral term to the period.
  wire [ADJ_W-1:0] itr_adjust_s1 = itr_step_on_s1 ?
      {itr_step_s1, {(PERIOD_FRAC - STEP_FRAC) {1'b0}}} : {ADJ_W{1'b0}};

  // NCO, history and backlog
  wire itr_req_s4;
  wire itr_older_s4;
  wire [MU_W-1:0] itr_mu_s4;
  wire [FLAG_W-1:0] itr_flags_s4;
  wire itr_slip_s4;
  wire [HIST_W-1:0] itr_hist_s4;

  rft_itr_nco u_nco (
      .clk(clk),
      .rst_n(rst_n),
      .itr_valid_s1(itr_valid_s1),
      .itr_enable_s1(itr_enable_s1),
      .itr_load_s1(itr_load_s1),
      .itr_sample_s1(itr_sample_s1),
      .itr_flags_s1(itr_flags_s1),
      .itr_period_s1(itr_period_s1),
      .itr_start_s1(itr_start_s1),
      .itr_adjust_s1(itr_adjust_s1),
      .itr_req_s4(itr_req_s4),
      .itr_older_s4(itr_older_s4),
      .itr_mu_s4(itr_mu_s4),
      .itr_flags_s4(itr_flags_s4),
      .itr_slip_s4(itr_slip_s4),
      .itr_hist_s4(itr_hist_s4)
  );

  // interpolator
  wire [X_W-1:0] itr_interp_s7;

  rft_itr_farrow u_farrow (
      .clk(clk),
      .itr_hist_s4(itr_hist_s4),
      .itr_older_s4(itr_older_s4),
      .itr_mu_s4(itr_mu_s4),
      .itr_interp_s7(itr_interp_s7)
  );

  // word control alongside the interpolator
  reg              itr_req_s5;
  reg              itr_req_s6;
  reg              itr_req_s7;
  reg [FLAG_W-1:0] itr_flags_s5;
  reg [FLAG_W-1:0] itr_flags_s6;
  reg [FLAG_W-1:0] itr_flags_s7;
  reg              itr_slip_s5;
  reg              itr_slip_s6;
  reg              itr_slip_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_req_s5   <= 1'b0;
      itr_req_s6   <= 1'b0;
      itr_req_s7   <= 1'b0;
      itr_flags_s5 <= {FLAG_W{1'b0}};
      itr_flags_s6 <= {FLAG_W{1'b0}};
      itr_flags_s7 <= {FLAG_W{1'b0}};
      itr_slip_s5  <= 1'b0;
      itr_slip_s6  <= 1'b0;
      itr_slip_s7  <= 1'b0;
    end else begin
      itr_req_s5   <= itr_req_s4;
      itr_req_s6   <= itr_req_s5;
      itr_req_s7   <= itr_req_s6;
      itr_flags_s5 <= itr_flags_s4;
      itr_flags_s6 <= itr_flags_s5;
      itr_flags_s7 <= itr_flags_s6;
      itr_slip_s5  <= itr_slip_s4;
      itr_slip_s6  <= itr_slip_s5;
      itr_slip_s7  <= itr_slip_s6;
    end
  end

  // Two frames of latency keep the output in the input's slot, so the next
  // cycle's output slot is the slot after the current input word.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_valid <= 1'b0;
      itr_track <= ITR_SLOT_RESET;
      itr_sample <= {X_W{1'b0}};
      itr_flags <= {FLAG_W{1'b0}};
      itr_event <= {EVT_W{1'b0}};
      itr_event_track <= ITR_SLOT_RESET;
    end else begin
      itr_valid <= itr_req_s7;
      itr_track <= agc_track + 1'b1;
      itr_sample <= itr_req_s7 ? itr_interp_s7 : {X_W{1'b0}};
      itr_flags <= itr_flags_s7;
      itr_event <= itr_slip_s7 ? EVT_SLIP_BIT : {EVT_W{1'b0}};
      itr_event_track <= agc_track + 1'b1;
    end
  end

endmodule

// Equalizer word, flag, LMS and coefficient access rules, bound to rft_eq
module rft_chk_eq #(
    parameter int TRACKS_PER_LANE = 4,
    parameter int FIR_TAPS = 10
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          itr_valid,
    input logic [                   1:0] itr_track,
    input logic [                   3:0] itr_flags,
    input logic                          tdet_valid,
    input logic [                   1:0] tdet_track,
    input logic [                   3:0] tdet_flags,
    input logic [TRACKS_PER_LANE*32-1:0] lregs_trk_ctrl,
    input logic [TRACKS_PER_LANE*32-1:0] lregs_eq_cfg,
    input logic [       FIR_TAPS*10-1:0] eq_coef_s1,
    input logic [       FIR_TAPS*10-1:0] eq_coef_s2,
    input logic [       FIR_TAPS*10-1:0] eq_coef_next_s2,
    input logic [       FIR_TAPS*10-1:0] eq_frac_s0,
    input logic [       FIR_TAPS*10-1:0] eq_frac_s1,
    input logic [       FIR_TAPS*10-1:0] eq_frac_s2,
    input logic [       FIR_TAPS*10-1:0] eq_frac_s3,
    input logic [       FIR_TAPS*10-1:0] eq_frac_next_s2,
    input logic [                   1:0] eq_track_s1,
    input logic                          eq_ureg_pend,
    input logic                          eq_ureg_write,
    input logic [                   1:0] eq_ureg_track,
    input logic [                   3:0] eq_ureg_index,
    input logic [                   9:0] eq_ureg_wdata,
    input logic                          lregs_ureg_req,
    input logic                          lregs_ureg_write,
    input logic [                   1:0] lregs_ureg_track,
    // The window decode and the coefficient field are all that is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                  11:0] lregs_ureg_addr,
    input logic [                  31:0] lregs_ureg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          eq_reg_ack,
    input logic [                  31:0] eq_reg_rdata,
    input logic                          eq_valid,
    input logic [                   1:0] eq_track,
    input logic [                   7:0] eq_y,
    input logic [                   3:0] eq_flags
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  `include "rft_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TPL = TRACKS_PER_LANE;
  localparam int MAIN_TAP = FIR_TAPS / 2;
  localparam int LATENCY = 4;
  localparam int ACK_MIN = 2;
  localparam int ACK_MAX = 5;
  localparam int SETTLED_AGE = 32;
  localparam int HIST = MAX_FIR_TAPS + TDET_DELAY + 1;
  localparam int PAIR_LOW = MAIN_TAP - 1;
  localparam int PAIR_HIGH = MAIN_TAP + 1;

  function automatic logic [COEF_W-1:0] main_of(input logic [FIR_TAPS*COEF_W-1:0] set);
    return set[MAIN_TAP*COEF_W+:COEF_W];
  endfunction

  function automatic logic [COEF_W:0] diff_of(input logic [FIR_TAPS*COEF_W-1:0] set);
    return {set[PAIR_LOW*COEF_W+COEF_W-1], set[PAIR_LOW*COEF_W+:COEF_W]} -
        {set[PAIR_HIGH*COEF_W+COEF_W-1], set[PAIR_HIGH*COEF_W+:COEF_W]};
  endfunction

  function automatic logic frac_shared(input logic [FIR_TAPS*COEF_W-1:0] set);
    return set[MAIN_TAP*COEF_W+:COEF_W] == '0 && set[PAIR_HIGH*COEF_W+:COEF_W] == '0;
  endfunction

  // coefficient access
  logic chk_hit;
  logic chk_pend;
  logic chk_write;
  logic [1:0] chk_track;
  logic [3:0] chk_index;
  logic [COEF_W-1:0] chk_wdata;
  logic [COEF_W-1:0] chk_coef[FRAME_LEN][MAX_FIR_TAPS];

  int chk_since_reset;

  // A track whose LMS may have run no longer matches the written values,
  // except at the main tap.
  logic [FRAME_LEN-1:0] chk_adapted;

  assign chk_hit = lregs_ureg_req && lregs_ureg_addr[11:6] == R_FIR_COEF_BASE[11:6];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_since_reset <= 0;
      chk_adapted <= '0;
      chk_pend <= 1'b0;
      chk_write <= 1'b0;
      chk_track <= '0;
      chk_index <= '0;
      chk_wdata <= '0;
      for (int t = 0; t < FRAME_LEN; t++) begin
        for (int i = 0; i < MAX_FIR_TAPS; i++) chk_coef[t][i] <= (i == MAIN_TAP) ? 10'h100 : '0;
      end
    end else begin
      if (chk_since_reset < SETTLED_AGE) chk_since_reset <= chk_since_reset + 1;
      if (tdet_valid && 32'(tdet_track) < TPL && lregs_eq_cfg[32*tdet_track+F_EQ_LMS_EN]) begin
        chk_adapted[tdet_track] <= 1'b1;
      end
      if (chk_hit) begin
        chk_pend  <= 1'b1;
        chk_write <= lregs_ureg_write;
        chk_track <= lregs_ureg_track;
        chk_index <= lregs_ureg_addr[5:2];
        chk_wdata <= lregs_ureg_wdata[COEF_W-1:0];
      end else if (eq_reg_ack) begin
        chk_pend <= 1'b0;
      end
      if (eq_reg_ack && chk_write && 32'(chk_index) < FIR_TAPS) begin
        chk_coef[chk_track][chk_index] <= chk_wdata;
      end
    end
  end

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) chk_hit |-> !chk_pend || eq_reg_ack)
  else $error("coefficient request while one is pending");
  // After reset an access also waits until the input slots advance, which
  // takes the upstream pipeline depth plus one frame.
  a_ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_hit && chk_since_reset == SETTLED_AGE |-> ##[ACK_MIN:ACK_MAX] eq_reg_ack)
  else $error("coefficient access not acknowledged in time");
  a_ack_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_hit |-> ##[ACK_MIN:SETTLED_AGE+ACK_MAX] eq_reg_ack)
  else $error("coefficient access after reset not acknowledged");
  a_ack_once :
  assert property (@(posedge clk) disable iff (!rst_n) eq_reg_ack |-> chk_pend)
  else $error("ack without a pending coefficient access");
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   eq_reg_ack && !chk_write && (!chk_adapted[chk_track] || chk_index == MAIN_TAP)
                   |-> eq_reg_rdata == ((32'(chk_index) < FIR_TAPS) ?
                                        32'(chk_coef[chk_track][chk_index]) : 32'd0))
  else $error("coefficient read returned %h", eq_reg_rdata);
  // Outputs are checked from the second clock edge in reset on, because the
  // flops are unknown at power-up until the first one. The start flag is set
  // procedurally, so it holds even when the flops start from random values.
  bit chk_started;

  initial begin
    chk_started = 1'b0;
    @(posedge clk);
    chk_started = 1'b1;
  end

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) chk_started && !rst_n && $past(
      !rst_n
  ) |-> !eq_valid && !eq_reg_ack && eq_flags == '0)
  else $error("equalizer outputs active in reset");

  // Reference of the flag rule: per-track flag history of the valid words,
  // cleared while the track is disabled, and the expected flags delayed to
  // the output.
  logic [FLAG_W-1:0] chk_history[FRAME_LEN][HIST];
  logic [FLAG_W-1:0] chk_flags_in;
  logic [FLAG_W-1:0] chk_flags_pipe[LATENCY];
  logic [LATENCY-1:0] chk_valid_pipe;
  logic [1:0] chk_track_pipe[LATENCY];
  logic [3:0] chk_age;

  logic chk_enabled;
  assign chk_enabled = 32'(itr_track) < TPL && lregs_trk_ctrl[32*itr_track];

  always_comb begin
    logic [FLAG_W-1:0] line[MAX_FIR_TAPS];
    chk_flags_in = '0;
    for (int i = 0; i < MAX_FIR_TAPS; i++) line[i] = chk_history[itr_track][i];
    if (itr_valid) begin
      for (int i = MAX_FIR_TAPS - 1; i > 0; i--) line[i] = line[i-1];
      line[0] = itr_flags;
      chk_flags_in[FLAG_ERASE] = line[MAIN_TAP][FLAG_ERASE];
      chk_flags_in[FLAG_SLIP] = line[MAIN_TAP][FLAG_SLIP];
      chk_flags_in[FLAG_PRE] = line[MAIN_TAP][FLAG_PRE];
      for (int i = 0; i < FIR_TAPS; i++) chk_flags_in[FLAG_FREEZE] |= line[i][FLAG_FREEZE];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_valid_pipe <= '0;
      chk_age <= '0;
      for (int s = 0; s < LATENCY; s++) begin
        chk_flags_pipe[s] <= '0;
        chk_track_pipe[s] <= '0;
      end
      for (int t = 0; t < FRAME_LEN; t++) begin
        for (int i = 0; i < HIST; i++) chk_history[t][i] <= '0;
      end
    end else begin
      if (chk_age != 4'(LATENCY)) chk_age <= chk_age + 4'd1;
      chk_valid_pipe <= {chk_valid_pipe[LATENCY-2:0], itr_valid};
      chk_flags_pipe[0] <= chk_flags_in;
      chk_track_pipe[0] <= itr_track;
      for (int s = 1; s < LATENCY; s++) begin
        chk_flags_pipe[s] <= chk_flags_pipe[s-1];
        chk_track_pipe[s] <= chk_track_pipe[s-1];
      end
      if (itr_valid) begin
        for (int i = HIST - 1; i > 0; i--) begin
          chk_history[itr_track][i] <= chk_history[itr_track][i-1];
        end
        chk_history[itr_track][0] <= itr_flags;
      end else if (!chk_enabled) begin
        for (int i = 0; i < HIST; i++) chk_history[itr_track][i] <= '0;
      end
    end
  end

  a_word_latency :
  assert property (@(posedge clk) disable iff (!rst_n) chk_age == 4'(LATENCY) |->
                   eq_valid == chk_valid_pipe[LATENCY-1] &&
                   eq_track == chk_track_pipe[LATENCY-1])
  else $error("equalizer word does not follow its input");
  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n) chk_age == 4'(LATENCY) && eq_valid |->
                   eq_flags == chk_flags_pipe[LATENCY-1])
  else $error("equalizer flags %b, expected %b", eq_flags, chk_flags_pipe[LATENCY-1]);
  a_invalid_is_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !eq_valid |-> eq_y == '0 && eq_flags == '0)
  else $error("invalid equalizer word carries data or flags");

  // LMS: the error word of step j needs z(j + TDET_DELAY) two frames back,
  // and its regressor starts behind the word of the previous frame if that
  // one was valid.
  logic chk_frozen;
  logic chk_lms_enabled;
  always_comb begin
    int base;
    base = TDET_DELAY + (chk_valid_pipe[LATENCY-1] ? 1 : 0);
    chk_frozen = tdet_flags[FLAG_FREEZE];
    for (int i = 0; i < FIR_TAPS; i++) chk_frozen |= chk_history[itr_track][base+i][FLAG_FREEZE];
    chk_lms_enabled = 32'(itr_track) < TPL && lregs_eq_cfg[32*itr_track+F_EQ_LMS_EN] &&
        !lregs_trk_ctrl[32*itr_track+F_CTRL_ADAPT_HOLD];
  end

  logic chk_still_l0;
  assign chk_still_l0 = !tdet_valid || chk_frozen || !chk_lms_enabled;

  a_error_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tdet_valid && chk_since_reset == SETTLED_AGE |-> tdet_track == itr_track)
  else $error("error word for slot %0d arrives in slot %0d", tdet_track, itr_track);
  a_error_has_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tdet_valid && chk_since_reset == SETTLED_AGE |-> $past(
      itr_valid, 8
  ))
  else $error("error word without an interpolant two frames before");

  a_main_tap_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   eq_coef_next_s2[MAIN_TAP*COEF_W+:COEF_W] == eq_coef_s2[MAIN_TAP*COEF_W+:COEF_W])
  else $error("LMS moved the main tap");
  a_pair_difference :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      eq_coef_next_s2[PAIR_LOW*COEF_W+:COEF_W]
  ) - $signed(
      eq_coef_next_s2[PAIR_HIGH*COEF_W+:COEF_W]
  ) == $signed(
      eq_coef_s2[PAIR_LOW*COEF_W+:COEF_W]
  ) - $signed(
      eq_coef_s2[PAIR_HIGH*COEF_W+:COEF_W]
  ))
  else $error("LMS moved the difference of the taps beside the main tap");
  a_frozen_still :
  assert property (@(posedge clk) disable iff (!rst_n) chk_still_l0 |->
                   ##2 eq_coef_next_s2 == eq_coef_s2 && eq_frac_next_s2 == eq_frac_s2)
  else $error("a frozen, disabled or missing error word moved a coefficient");
  a_pair_fraction_shared :
  assert property (@(posedge clk) disable iff (!rst_n) frac_shared(
      eq_frac_s0
  ) && frac_shared(
      eq_frac_s1
  ) && frac_shared(
      eq_frac_s2
  ) && frac_shared(
      eq_frac_s3
  ))
  else $error("fraction stored at the main tap or the high pair tap");

  // Coefficient store, the proved properties of dv/formal/eq_store.sby. The
  // ring entry at stage 1 comes back four cycles later, and only a write of
  // its own track to the main or a pair tap may have changed those taps.
  logic chk_store_s1;
  logic chk_store_main;
  logic chk_store_pair;
  assign chk_store_s1 = eq_reg_ack && chk_write && chk_track == eq_track_s1;
  assign chk_store_main = chk_store_s1 && 32'(chk_index) == MAIN_TAP;
  assign chk_store_pair = chk_store_s1 &&
      (32'(chk_index) == PAIR_LOW || 32'(chk_index) == PAIR_HIGH);

  a_store_main :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_since_reset >= FRAME_LEN && !chk_store_main |->
                   main_of(
      eq_coef_s1
  ) == $past(
      main_of(eq_coef_s1), FRAME_LEN
  ))
  else $error("main tap of the entry at stage 1 changed without a write");
  a_store_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_since_reset >= FRAME_LEN && !chk_store_pair |->
                   diff_of(
      eq_coef_s1
  ) == $past(
      diff_of(eq_coef_s1), FRAME_LEN
  ))
  else $error("pair difference of the entry at stage 1 changed without a write");
  a_write_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_store_s1 && 32'(chk_index) < FIR_TAPS |->
                   eq_coef_s1[chk_index*COEF_W+:COEF_W] == chk_wdata)
  else $error("coefficient write did not apply exactly");
  a_ack_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) eq_reg_ack |-> chk_track == eq_track_s1)
  else $error("coefficient access served in slot %0d for track %0d", eq_track_s1, chk_track);
  a_access_registers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_write == eq_ureg_write && chk_track == eq_ureg_track &&
                   chk_index == eq_ureg_index && chk_wdata == eq_ureg_wdata &&
                   chk_pend == (eq_ureg_pend || eq_reg_ack) && !(eq_ureg_pend && eq_reg_ack))
  else $error("coefficient access registers differ from the request");

endmodule

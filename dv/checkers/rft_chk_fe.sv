// Front-end invariants, bound to rft_fe
module rft_chk_fe #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              fe_valid,
    input logic        [                1:0] fe_track,
    input logic        [                9:0] fe_sample,
    input logic        [                3:0] fe_flags,
    input logic        [               15:0] fe_event,
    input logic        [                1:0] fe_event_track,
    input logic        [TRACKS_PER_LANE-1:0] fe_ta_active,
    input logic        [TRACKS_PER_LANE-1:0] fe_dropout_active,
    input logic        [                1:0] fe_slot_s4,
    input logic        [                3:0] fe_sel_s4,
    input logic        [                3:0] fe_fast_sel_s4,
    input logic        [                3:0] fe_slow_sel_s4,
    input logic                              fe_ta_s4,
    input logic                              fe_en_s4,
    input logic                              fe_dc_loop_en_s4,
    input logic signed [               23:0] fe_dc_next_s4,
    input logic        [                7:0] fe_code_s4,
    input logic        [                7:0] fe_code_next_s4,
    input logic        [                1:0] fe_hyst_s4
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TPL = TRACKS_PER_LANE;
  localparam logic [EVT_W-1:0] FE_EVENTS = EVT_W'((1 << EVT_SAT) | (1 << EVT_TA) |
      (1 << EVT_DROPOUT) | (1 << EVT_FRAME_ERR));

  logic fe_erase;
  logic fe_erase_cause;
  logic [TPL-1:0] chk_ta_before;
  logic [TPL-1:0] chk_dropout_before;

  always_ff @(posedge clk) begin
    chk_ta_before <= fe_ta_active;
    chk_dropout_before <= fe_dropout_active;
  end

  assign fe_erase = fe_flags[FLAG_ERASE];
  assign fe_erase_cause = fe_ta_active[fe_track] | fe_dropout_active[fe_track] |
      fe_event[EVT_SAT] | fe_event[EVT_FRAME_ERR];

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
  ) |-> !fe_valid && fe_event == '0 && fe_flags == '0)
  else $error("front end output active in reset");

  // flags
  a_invalid_is_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_valid |-> fe_sample == '0 && fe_flags == '0)
  else $error("invalid word carries data or flags");
  a_erase_with_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) fe_flags[FLAG_ERASE] == fe_flags[FLAG_FREEZE])
  else $error("ERASE and FREEZE differ");
  a_no_slip :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_flags[FLAG_SLIP])
  else $error("front end set SLIP");
  a_erase_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) fe_valid |-> fe_erase == fe_erase_cause)
  else $error("ERASE on track %0d does not match its causes", fe_track);

  // events
  a_event_codes :
  assert property (@(posedge clk) disable iff (!rst_n) (fe_event & ~FE_EVENTS) == '0)
  else $error("front end raised a foreign event code");
  a_event_on_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fe_event != '0 |-> fe_valid && fe_event_track == fe_track)
  else $error("event without its word");
  a_ta_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fe_event[EVT_TA] |-> fe_ta_active[fe_track] && !chk_ta_before[fe_track])
  else $error("TA event without a rising TA status");
  a_dropout_start :
  assert property (@(posedge clk) disable iff (!rst_n) fe_event[EVT_DROPOUT] |->
                   fe_dropout_active[fe_track] && !chk_dropout_before[fe_track])
  else $error("dropout event without a rising dropout status");

  // Offset code and hysteresis, from the estimate after each update. A slot
  // is checked once the track has loaded OFS_INIT since reset, because only
  // that load ties the code to the estimate.
  logic [3:0] chk_loaded;
  longint chk_estimate;
  longint chk_hyst;
  longint chk_code_new;
  longint chk_code_old;
  logic chk_in_new_band;
  logic chk_in_old_band;
  logic chk_loop_runs;

  always_comb begin
    chk_estimate = longint'($signed(fe_dc_next_s4));
    chk_hyst = longint'(fe_hyst_s4) * 4096;
    chk_code_new = longint'($signed(fe_code_next_s4));
    chk_code_old = longint'($signed(fe_code_s4));
    chk_in_new_band = chk_estimate >= chk_code_new * 65536 - chk_hyst &&
        chk_estimate < (chk_code_new + 1) * 65536 + chk_hyst;
    chk_in_old_band = chk_estimate >= chk_code_old * 65536 - chk_hyst &&
        chk_estimate < (chk_code_old + 1) * 65536 + chk_hyst;
    chk_loop_runs = fe_en_s4 && fe_dc_loop_en_s4 && chk_loaded[fe_slot_s4];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) chk_loaded <= '0;
    else if (!fe_en_s4 || !fe_dc_loop_en_s4) chk_loaded[fe_slot_s4] <= 1'b1;
  end

  a_code_band :
  assert property (@(posedge clk) disable iff (!rst_n) chk_loaded[fe_slot_s4] |-> chk_in_new_band)
  else $error("offset code %0d does not cover the DC estimate", $signed(fe_code_next_s4));
  a_code_hysteresis :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_loop_runs && fe_code_next_s4 != fe_code_s4 |->
                   !chk_in_old_band && chk_code_new == chk_estimate >>> 16)
  else $error("offset code moved while the estimate was inside its band");

  // stage 4 selects by a one-hot slot
  a_sel_s4 :
  assert property (@(posedge clk) disable iff (!rst_n) fe_sel_s4 == 4'(1 << fe_slot_s4))
  else $error("stage 4 selects %b in slot %0d", fe_sel_s4, fe_slot_s4);
  a_shift_sel_s4 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fe_fast_sel_s4 == (fe_sel_s4 & {4{fe_ta_s4}}) &&
                   fe_slow_sel_s4 == (fe_sel_s4 & {4{!fe_ta_s4}}))
  else
    $error(
        "DC shift selects %b and %b disagree with slot select %b and ta %b",
        fe_fast_sel_s4,
        fe_slow_sel_s4,
        fe_sel_s4,
        fe_ta_s4
    );

  // status changes only in the track's own slot
  for (genvar t = 0; t < TPL; t++) begin : g_status
    a_ta_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        fe_ta_active[t]
    ) |-> fe_track == 2'(t))
    else $error("TA status of track %0d changed outside its slot", t);
    a_dropout_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        fe_dropout_active[t]
    ) |-> fe_track == 2'(t))
    else $error("dropout status of track %0d changed outside its slot", t);
  end

endmodule

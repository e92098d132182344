// Write stream, writer bus and gate rules, bound to rft_wfmt
module rft_chk_wfmt #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [   TRACKS_PER_LANE-1:0] wr_tvalid,
    input logic [   TRACKS_PER_LANE-1:0] wr_tready,
    input logic [   TRACKS_PER_LANE-1:0] wr_tlast,
    input logic [TRACKS_PER_LANE*32-1:0] lregs_trk_ctrl,
    input logic                          wb_strobe,
    input logic [                   1:0] wb_track,
    input logic                          wb_nrz,
    input logic [                   2:0] wb_precomp,
    input logic [   TRACKS_PER_LANE-1:0] wb_gate,
    input logic [                  15:0] wfmt_event,
    input logic [                   1:0] wfmt_event_track,
    input logic [                   1:0] wfmt_fill_h
);

  localparam int TPL = TRACKS_PER_LANE;
  localparam int WRITE_EN = 4;
  localparam int EVT_UNDERRUN = 14;

  logic [TPL-1:0] chk_write_en;

  always_comb begin
    for (int t = 0; t < TPL; t++) chk_write_en[t] = lregs_trk_ctrl[32*t+WRITE_EN];
  end

  // The bus slot advances by one every cycle. The reset is taken as sampled,
  // because the synchronized reset rises at the edge that starts the check.
  a_slot_order :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> wb_track == 2'($past(wb_track) + 1));

  // strobes only for built tracks, and nothing rides a cycle without a strobe
  a_strobe_track :
  assert property (@(posedge clk) disable iff (!rst_n) wb_strobe |-> 32'(wb_track) < TPL);
  a_quiet_without_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) !wb_strobe |-> !wb_nrz && wb_precomp == 0);
  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n) (wfmt_event & ~(16'd1 << EVT_UNDERRUN)) == 0);

  // UNDERRUN, also for a misplaced TLAST, only on a track that is writing
  a_underrun_in_sector :
  assert property (@(posedge clk) disable iff (!rst_n)
      wfmt_event[EVT_UNDERRUN] |-> 32'(wfmt_event_track) < TPL && wb_gate[wfmt_event_track])
  else $error("UNDERRUN on slot %0d, which is not writing", wfmt_event_track);

  // A byte with TLAST ends the sector's data: no byte is taken after it until
  // the sector's gate has fallen or WRITE_EN is cleared.
  logic [TPL-1:0] chk_ended;
  logic [TPL-1:0] chk_gate_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ended <= '0;
      chk_gate_last <= '0;
    end else begin
      chk_gate_last <= wb_gate;
      for (int t = 0; t < TPL; t++) begin
        if (!chk_write_en[t] || (!wb_gate[t] && chk_gate_last[t])) chk_ended[t] <= 1'b0;
        else if (wr_tvalid[t] && wr_tready[t] && wr_tlast[t]) chk_ended[t] <= 1'b1;
      end
    end
  end

  // buffer of two bytes per track, seen at the head of the ring
  a_fill :
  assert property (@(posedge clk) disable iff (!rst_n) wfmt_fill_h <= 2);

  for (genvar t = 0; t < TPL; t++) begin : g_track
    // ready only in the cycle before the track's bus slot, and never while
    // the writer is disabled
    a_ready_slot :
    assert property (@(posedge clk) disable iff (!rst_n) wr_tready[t] |-> wb_track == 2'(t - 1));
    a_no_byte_after_tlast :
    assert property (@(posedge clk) disable iff (!rst_n) chk_ended[t] |-> !wr_tready[t])
    else $error("track %0d: ready after a byte with TLAST in the same sector", t);
    a_ready_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) wr_tready[t] |-> chk_write_en[t]);

    // a strobe falls inside the gate, and the gate rises only with a strobe
    a_strobe_in_gate :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_strobe && wb_track == 2'(t) |-> wb_gate[t]);
    a_gate_rises_with_strobe :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        wb_gate[t]
    ) |-> wb_strobe && wb_track == 2'(t));
    a_gate_in_slot :
    assert property (@(posedge clk) disable iff (!rst_n) wb_gate[t] != $past(
        wb_gate[t]
    ) |-> wb_track == 2'(t));
    a_gate_needs_enable :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        wb_gate[t]
    ) |-> $past(
        chk_write_en[t]
    ));
  end

  // Outputs are checked from the second clock edge in reset on, because the
  // flops are unknown at power-up until the first one. The start flag is set
  // procedurally, so it holds even when the flops start from random values.
  bit chk_started;

  initial begin
    chk_started = 1'b0;
    @(posedge clk);
    chk_started = 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) chk_started && !rst_n && $past(
      !rst_n
  ) |-> wr_tready == 0 && !wb_strobe && wb_gate == 0);

endmodule

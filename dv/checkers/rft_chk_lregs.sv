// Lane register block rules, bound to rft_lregs
module rft_chk_lregs #(
    parameter int TRACKS_PER_LANE = 4,
    parameter int ACK_BOUND = 64
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          lreg_req,
    input logic                          lreg_write,
    input logic [                   1:0] lreg_track,
    input logic [                  31:0] lreg_wdata,
    input logic                          lreg_ack,
    input logic [                  31:0] lreg_rdata,
    input logic                          lreg_err,
    input logic                          lregs_ureg_req,
    input logic [                   1:0] lregs_ureg_track,
    input logic                          eq_reg_ack,
    input logic                          sova_reg_ack,
    input logic                          lregs_write_s0,
    input logic                          lregs_count_read_s0,
    input logic [                  31:0] lregs_sel_s0,
    input logic [                   1:0] lregs_owner_s0,
    input logic [TRACKS_PER_LANE*16-1:0] lregs_trk_event,
    input logic [   TRACKS_PER_LANE-1:0] lregs_irq_trk,
    input logic [   TRACKS_PER_LANE-1:0] lregs_enable,
    input logic [                  15:0] fe_event,
    input logic [                   1:0] fe_event_track,
    input logic [                  15:0] itr_event,
    input logic [                   1:0] itr_event_track,
    input logic [                  15:0] frm_event,
    input logic [                   1:0] frm_event_track,
    input logic [                  15:0] out_event,
    input logic [                   1:0] out_event_track,
    input logic [                  15:0] ppp_event,
    input logic [                   1:0] ppp_event_track,
    input logic [                  15:0] stat_event,
    input logic [                   1:0] stat_event_track,
    input logic [                  15:0] wfmt_event,
    input logic [                   1:0] wfmt_event_track
);

  `include "rft_defs.vh"
  `include "rft_regmap.vh"

  localparam int TPL = TRACKS_PER_LANE;
  localparam logic [1:0] OWNER_TRACK = 2'd1;
  localparam int ENABLE_LOW_MIN = 32;

  logic lregs_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) lregs_busy <= 1'b0;
    else if (lreg_req) lregs_busy <= 1'b1;
    else if (lreg_ack) lregs_busy <= 1'b0;
  end

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) lreg_req |-> !lregs_busy);
  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) lreg_ack |-> lregs_busy);
  a_ack_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) lreg_req |-> ##[1:ACK_BOUND] lreg_ack);
  a_unit_ack_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !(eq_reg_ack && sova_reg_ack));
  a_ureg_within_request :
  assert property (@(posedge clk) disable iff (!rst_n) lregs_ureg_req |-> lregs_busy);

  // track numbers stay below TRACKS_PER_LANE
  a_refused_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      lreg_req && lreg_track >= TPL |=> lreg_ack && lreg_err && lreg_rdata == '0);
  a_write_track_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) lregs_write_s0 |-> lreg_track < TPL);
  a_count_read_track_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) lregs_count_read_s0 |-> lreg_track < TPL);
  a_ureg_track_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) lregs_ureg_req |-> lregs_ureg_track < TPL);
  a_fe_event_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fe_event != '0 |-> fe_event_track < TPL);
  a_itr_event_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) itr_event != '0 |-> itr_event_track < TPL);
  a_frm_event_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) frm_event != '0 |-> frm_event_track < TPL);
  a_out_event_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_event != '0 |-> out_event_track < TPL);
  a_ppp_event_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ppp_event != '0 |-> ppp_event_track < TPL);
  a_stat_event_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) stat_event != '0 |-> stat_event_track < TPL);
  a_wfmt_event_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) wfmt_event != '0 |-> wfmt_event_track < TPL);

  // Interrupt status of each track after the chapter's rule: a W1C write
  // clears its bits at the edge that ends its cycle, and an event of the same
  // cycle sets its bit again.
  logic [EVT_W-1:0] chk_w1c[TPL];
  logic [EVT_W-1:0] chk_event[TPL];
  logic [EVT_W-1:0] chk_status[TPL];
  logic [EVT_W-1:0] chk_enable[TPL];
  logic [EVT_W-1:0] chk_read_status;

  always_comb begin
    for (int t = 0; t < TPL; t++) begin
      chk_event[t] = lregs_trk_event[EVT_W*t+:EVT_W];
      chk_w1c[t] = (lregs_write_s0 && lregs_sel_s0[SEL_IRQ_STATUS] && lreg_track == 2'(t)) ?
          lreg_wdata[EVT_W-1:0] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TPL; t++) begin
        chk_status[t] <= '0;
        chk_enable[t] <= '0;
      end
    end else begin
      for (int t = 0; t < TPL; t++) begin
        chk_status[t] <= (chk_status[t] & ~chk_w1c[t]) | chk_event[t];
        if (lregs_write_s0 && lregs_sel_s0[SEL_IRQ_ENABLE] && lreg_track == 2'(t))
          chk_enable[t] <= lreg_wdata[EVT_W-1:0];
      end
    end
  end

  always_comb begin
    chk_read_status = '0;
    for (int t = 0; t < TPL; t++) if (lreg_track == 2'(t)) chk_read_status = chk_status[t];
  end

  a_irq_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      lreg_req && !lreg_write && lregs_owner_s0 == OWNER_TRACK && lregs_sel_s0[SEL_IRQ_STATUS] |=>
      lreg_ack && lreg_rdata == {16'h0, $past(
      chk_read_status
  )});

  for (genvar t = 0; t < TPL; t++) begin : g_track
    a_irq_of_status :
    assert property (@(posedge clk) disable iff (!rst_n)
        lregs_irq_trk[t] == |(chk_status[t] & chk_enable[t]));

    // A clear that meets its enabled event leaves the interrupt high.
    a_clear_meets_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        (chk_w1c[t] & chk_event[t] & chk_enable[t]) != '0 |=> lregs_irq_trk[t]);

    c_clear_meets_event :
    cover property (@(posedge clk) disable iff (!rst_n) (chk_w1c[t] & chk_event[t]) != '0);

    // the applied ENABLE stays low long enough to drain the read path
    a_enable_low_min :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        lregs_enable[t]
    ) |-> !lregs_enable[t] [* ENABLE_LOW_MIN]);
  end

endmodule

// Proof harness of the equalizer's coefficient store: free words, error words and accesses
module rft_fv_eq_store #(
    parameter int TRACKS_PER_LANE = 2,
    parameter int FIR_TAPS = 10
) (
    input logic                          clk,
    input logic                          reset_request,
    input logic                          itr_valid,
    input logic [                   1:0] itr_track,
    input logic [                   9:0] itr_sample,
    input logic [                   3:0] itr_flags,
    input logic                          tdet_valid,
    input logic [                   1:0] tdet_track,
    input logic [                   7:0] tdet_y,
    input logic [                   9:0] tdet_s,
    input logic [                   3:0] tdet_flags,
    input logic [TRACKS_PER_LANE*32-1:0] lregs_trk_ctrl,
    input logic [TRACKS_PER_LANE*32-1:0] lregs_eq_cfg,
    input logic                          lregs_ureg_req,
    input logic                          lregs_ureg_write,
    input logic [                   1:0] lregs_ureg_track,
    input logic [                  11:0] lregs_ureg_addr,
    input logic [                  31:0] lregs_ureg_wdata
);

  logic        started = 1'b0;
  logic        rst_n;
  logic        eq_reg_ack;
  logic [31:0] eq_reg_rdata;
  logic        eq_valid;
  logic [ 1:0] eq_track;
  logic [ 7:0] eq_y;
  logic [ 3:0] eq_flags;

  // reset in the first cycle, then whenever the solver likes
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  rft_eq #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE),
      .FIR_TAPS(FIR_TAPS)
  ) u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .itr_valid(itr_valid),
      .itr_track(itr_track),
      .itr_sample(itr_sample),
      .itr_flags(itr_flags),
      .tdet_valid(tdet_valid),
      .tdet_track(tdet_track),
      .tdet_y(tdet_y),
      .tdet_s(tdet_s),
      .tdet_flags(tdet_flags),
      .lregs_trk_ctrl(lregs_trk_ctrl),
      .lregs_eq_cfg(lregs_eq_cfg),
      .lregs_ureg_req(lregs_ureg_req),
      .lregs_ureg_write(lregs_ureg_write),
      .lregs_ureg_track(lregs_ureg_track),
      .lregs_ureg_addr(lregs_ureg_addr),
      .lregs_ureg_wdata(lregs_ureg_wdata),
      .eq_reg_ack(eq_reg_ack),
      .eq_reg_rdata(eq_reg_rdata),
      .eq_valid(eq_valid),
      .eq_track(eq_track),
      .eq_y(eq_y),
      .eq_flags(eq_flags)
  );

endmodule

// Properties of the store, bound into rft_eq so that they see its rings
module rft_fv_eq_store_props #(
    parameter int TRACKS_PER_LANE = 2,
    parameter int FIR_TAPS = 10
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            1:0] itr_track,
    input logic                   lregs_ureg_req,
    input logic                   lregs_ureg_write,
    input logic [            1:0] lregs_ureg_track,
    input logic [           11:0] lregs_ureg_addr,
    input logic [           31:0] lregs_ureg_wdata,
    input logic                   eq_reg_ack,
    input logic                   eq_ureg_pend,
    input logic                   eq_ureg_write,
    input logic [            1:0] eq_ureg_track,
    input logic [            3:0] eq_ureg_index,
    input logic [            9:0] eq_ureg_wdata,
    input logic [            1:0] eq_track_s1,
    input logic [FIR_TAPS*10-1:0] eq_coef_s0,
    input logic [FIR_TAPS*10-1:0] eq_coef_s1,
    input logic [FIR_TAPS*10-1:0] eq_coef_s2,
    input logic [FIR_TAPS*10-1:0] eq_coef_s3,
    input logic [FIR_TAPS*10-1:0] eq_coef_next_s2,
    input logic [FIR_TAPS*10-1:0] eq_frac_s0,
    input logic [FIR_TAPS*10-1:0] eq_frac_s1,
    input logic [FIR_TAPS*10-1:0] eq_frac_s2,
    input logic [FIR_TAPS*10-1:0] eq_frac_s3
);

  localparam int TPL = TRACKS_PER_LANE;
  localparam int COEF_W = 10;
  localparam int MAIN_TAP = FIR_TAPS / 2;
  localparam int PAIR_LOW = MAIN_TAP - 1;
  localparam int PAIR_HIGH = MAIN_TAP + 1;
  localparam int HISTORY = 4;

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

  // input rules: slot-locked words, one access at a time to a real track
  logic [1:0] fv_prev_track;
  logic       fv_pend;
  logic       fv_hit;

  assign fv_hit = lregs_ureg_req && lregs_ureg_addr[11:6] == 6'h04;

  always_ff @(posedge clk) fv_prev_track <= itr_track;

  p_slot_locked :
  assume property (@(posedge clk) itr_track == fv_prev_track + 2'd1);
  p_one_access :
  assume property (@(posedge clk) !fv_hit || !fv_pend || eq_reg_ack);
  p_real_track :
  assume property (@(posedge clk) !lregs_ureg_req || 32'(lregs_ureg_track) < TPL);

  // the access as the register block issued it
  logic              fv_write;
  logic [       1:0] fv_track;
  logic [       3:0] fv_index;
  logic [COEF_W-1:0] fv_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_pend  <= 1'b0;
      fv_write <= 1'b0;
      fv_track <= '0;
      fv_index <= '0;
      fv_wdata <= '0;
    end else if (fv_hit) begin
      fv_pend  <= 1'b1;
      fv_write <= lregs_ureg_write;
      fv_track <= lregs_ureg_track;
      fv_index <= lregs_ureg_addr[5:2];
      fv_wdata <= lregs_ureg_wdata[COEF_W-1:0];
    end else if (eq_reg_ack) begin
      fv_pend <= 1'b0;
    end
  end

  // main tap and pair difference of the entry at stage 1, four cycles back
  logic [HISTORY-1:0][COEF_W-1:0] fv_main_history;
  logic [HISTORY-1:0][  COEF_W:0] fv_diff_history;
  logic [        2:0]             fv_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_age <= '0;
    end else if (fv_age != 3'(HISTORY)) begin
      fv_age <= fv_age + 3'd1;
    end
  end

  always_ff @(posedge clk) begin
    fv_main_history <= {fv_main_history[HISTORY-2:0], main_of(eq_coef_s1)};
    fv_diff_history <= {fv_diff_history[HISTORY-2:0], diff_of(eq_coef_s1)};
  end

  logic fv_store_s1;
  logic fv_store_main;
  logic fv_store_pair;

  assign fv_store_s1   = eq_reg_ack && fv_write && fv_track == eq_track_s1;
  assign fv_store_main = fv_store_s1 && 32'(fv_index) == MAIN_TAP;
  assign fv_store_pair = fv_store_s1 && (32'(fv_index) == PAIR_LOW || 32'(fv_index) == PAIR_HIGH);

  // LMS stage
  a_lms_main :
  assert property (@(posedge clk) !rst_n || main_of(eq_coef_next_s2) == main_of(eq_coef_s2));
  a_lms_pair :
  assert property (@(posedge clk) !rst_n || diff_of(eq_coef_next_s2) == diff_of(eq_coef_s2));
  a_frac_shared :
  assert property (@(posedge clk) !rst_n || (frac_shared(
      eq_frac_s0
  ) && frac_shared(
      eq_frac_s1
  ) && frac_shared(
      eq_frac_s2
  ) && frac_shared(
      eq_frac_s3
  )));

  // store, per track over one frame
  a_store_main :
  assert property (@(posedge clk) !rst_n || fv_age != 3'(HISTORY) || fv_store_main || main_of(
      eq_coef_s1
  ) == fv_main_history[HISTORY-1]);
  a_store_pair :
  assert property (@(posedge clk) !rst_n || fv_age != 3'(HISTORY) || fv_store_pair || diff_of(
      eq_coef_s1
  ) == fv_diff_history[HISTORY-1]);
  a_write_exact :
  assert property (@(posedge clk) !rst_n || !fv_store_s1 || 32'(fv_index) >= FIR_TAPS ||
                   eq_coef_s1[fv_index*COEF_W+:COEF_W] == fv_wdata);
  a_ack_in_slot :
  assert property (@(posedge clk) !rst_n || !eq_reg_ack || (fv_pend && fv_track == eq_track_s1));

  // The access registers of the unit match the harness's copy, which closes
  // the induction over a pending access.
  a_access_copy :
  assert property (@(posedge clk) !rst_n || (fv_write == eq_ureg_write &&
                   fv_track == eq_ureg_track && fv_index == eq_ureg_index &&
                   fv_wdata == eq_ureg_wdata && fv_pend == (eq_ureg_pend || eq_reg_ack) &&
                   !(eq_ureg_pend && eq_reg_ack)));


  // reachability: an LMS step moves a pair tap, and a write of the main tap lands
  c_lms_step :
  cover property (@(posedge clk) rst_n &&
                  eq_coef_next_s2[PAIR_LOW*COEF_W+:COEF_W] != eq_coef_s2[PAIR_LOW*COEF_W+:COEF_W]);
  c_main_written :
  cover property (@(posedge clk) rst_n && fv_store_main && main_of(
      eq_coef_s1
  ) != fv_main_history[HISTORY-1]);

endmodule

bind rft_eq rft_fv_eq_store_props #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE),
    .FIR_TAPS(FIR_TAPS)
) u_fv_props (.*);

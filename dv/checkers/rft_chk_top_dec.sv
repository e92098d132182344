// One decision per equalized sample, in order, through the detector
module rft_chk_top_dec #(
    parameter int TRACKS_PER_LANE = 4,
    parameter int RELEASE_STEPS = 104,
    parameter int RELEASE_CYCLES = 10,
    parameter int EQ_LATENCY = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [TRACKS_PER_LANE-1:0] enable,
    input logic                       itr_valid,
    input logic [                1:0] itr_track,
    input logic                       eq_valid,
    input logic [                1:0] eq_track,
    input logic [                7:0] eq_y,
    input logic [                3:0] eq_flags,
    input logic                       sova_valid,
    input logic [                1:0] sova_track,
    input logic [                7:0] sova_y,
    input logic [                3:0] sova_flags
);

  localparam int Depth = 256;

  // pending steps per track, {y, flags}, oldest at the read pointer
  logic [               11:0] pending  [TRACKS_PER_LANE] [Depth];
  logic [                7:0] rd_ptr   [TRACKS_PER_LANE];
  logic [                7:0] wr_ptr   [TRACKS_PER_LANE];
  int                         steps    [TRACKS_PER_LANE];
  logic                       due      [ RELEASE_CYCLES];
  logic [                1:0] due_track[ RELEASE_CYCLES];
  int                         settled;
  logic [               11:0] head;
  logic                       head_ok;
  logic                       take;
  logic [TRACKS_PER_LANE-1:0] enable_q;

  assign take = eq_valid && int'(eq_track) < TRACKS_PER_LANE && enable[eq_track];

  always_comb begin
    head_ok = 1'b0;
    head = '0;
    if (sova_valid && int'(sova_track) < TRACKS_PER_LANE) begin
      head_ok = rd_ptr[sova_track] != wr_ptr[sova_track];
      head = pending[sova_track][rd_ptr[sova_track]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < TRACKS_PER_LANE; t++) begin
        rd_ptr[t] <= '0;
        wr_ptr[t] <= '0;
        steps[t]  <= 0;
      end
      for (int i = 0; i < RELEASE_CYCLES; i++) begin
        due[i] <= 1'b0;
        due_track[i] <= '0;
      end
      settled  <= 0;
      enable_q <= '0;
    end else begin
      enable_q <= enable;
      if (settled <= EQ_LATENCY) settled <= settled + 1;

      // release schedule: step j + L in, decision j out
      for (int i = RELEASE_CYCLES - 1; i > 0; i--) begin
        due[i] <= due[i-1];
        due_track[i] <= due_track[i-1];
      end
      due[0] <= take && steps[eq_track] >= RELEASE_STEPS;
      due_track[0] <= eq_track;

      for (int t = 0; t < TRACKS_PER_LANE; t++) begin
        // Steps taken before a track was disabled still leave, and the rest
        // of its old run is dropped when it is enabled again
        if (enable[t] && !enable_q[t]) begin
          rd_ptr[t] <= '0;
          wr_ptr[t] <= '0;
          steps[t]  <= 0;
        end else begin
          if (head_ok && int'(sova_track) == t) rd_ptr[t] <= rd_ptr[t] + 8'd1;
          if (take && int'(eq_track) == t) begin
            pending[t][wr_ptr[t]] <= {eq_y, eq_flags};
            wr_ptr[t] <= wr_ptr[t] + 8'd1;
            steps[t] <= steps[t] + 1;
          end
        end
      end
    end
  end

  a_decision_has_step :
  assert property (@(posedge clk) disable iff (!rst_n) sova_valid |-> head_ok)
  else $error("decision of track %0d without a pending step", $sampled(sova_track));

  a_decision_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sova_valid && head_ok |-> head == {sova_y, sova_flags})
  else
    $error(
        "decision of track %0d carries y %0d flags %0d, its step had y %0d flags %0d",
        $sampled(
            sova_track
        ),
        $signed(
            $sampled(sova_y)
        ),
        $sampled(
            sova_flags
        ),
        $signed(
            $sampled(head[10:3])
        ),
        $sampled(
            head[2:0]
        )
    );

  a_release_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      due[RELEASE_CYCLES-1] |->
      sova_valid && sova_track == due_track[RELEASE_CYCLES-1])
  else
    $error(
        "decision of track %0d not released with step j + L", $sampled(due_track[RELEASE_CYCLES-1])
    );

  a_no_early_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      sova_valid |-> due[RELEASE_CYCLES-1] && due_track[RELEASE_CYCLES-1] == sova_track)
  else $error("decision of track %0d released without its step j + L", $sampled(sova_track));

  a_one_word_per_interpolant :
  assert property (@(posedge clk) disable iff (!rst_n) settled > EQ_LATENCY |-> eq_valid == $past(
      itr_valid, EQ_LATENCY
  ) && eq_track == $past(
      itr_track, EQ_LATENCY
  ))
  else $error("equalizer word does not match the interpolant %0d cycles earlier", EQ_LATENCY);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) sova_valid && head_ok);

endmodule

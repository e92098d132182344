// Bound checker of the detector back half
module rft_chk_sova_back #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic clk,
    input logic rst_n,
    input logic acs_valid,
    input logic [1:0] acs_track,
    input logic [3:0] acs_flags,
    input logic sova_restart_s0,
    input logic tbk_raise,
    input logic surv_rd_en,
    input logic [$clog2(TRACKS_PER_LANE)+4:0] surv_rd_row,
    input logic rtm_wr_en,
    input logic [$clog2(TRACKS_PER_LANE)+3:0] rtm_wr_row,
    input logic rtm_release,
    input logic [5:0] rtm_release_index,
    input logic sova_valid,
    input logic [1:0] sova_track,
    input logic [3:0] sova_flags
);

  localparam int TPL = TRACKS_PER_LANE;

  // the release rule and the job shape of the specification
  localparam int RELEASE_LAG = 104;
  localparam int JOB_SPAN = 79;
  localparam int BLOCK = 32;
  localparam int JOB_GROUPS = 20;
  localparam int OUT_GROUPS = 8;
  localparam int SURV_STEPS = 128;
  localparam int SURV_GROUPS = SURV_STEPS / 4;
  localparam int RTM_GROUPS = 16;
  localparam int FLAG_PRE = 3;

  // Every count below is the checker's own, kept from the ACS words and the
  // restart decision. None is taken from the engine or the buffer.
  int steps[TPL];
  int reads_left[TPL];
  int writes_left[TPL];
  int next_read[TPL];
  int next_write[TPL];
  int row_group[TPL][RTM_GROUPS];
  int released[TPL];
  int pre_step[TPL];
  logic pre_due;
  logic [1:0] pre_due_q;
  logic [1:0] settled;
  logic ordered;
  logic [1:0] acs_track_q;

  // word of this cycle
  logic slot_used;
  int slot;
  int count_now;
  logic step_now;
  logic raise_due;
  logic release_due;

  always_comb begin
    slot = int'(acs_track);
    slot_used = slot < TPL;
    count_now = 0;
    if (slot_used) count_now = sova_restart_s0 ? 0 : steps[slot];
    step_now = slot_used && acs_valid;
    raise_due = step_now && count_now >= JOB_SPAN && (count_now - JOB_SPAN) % BLOCK == 0;
    release_due = step_now && count_now >= RELEASE_LAG;
    pre_due = release_due && pre_step[slot] == count_now - RELEASE_LAG;
  end

  // engine read and retiming write of this cycle
  int read_track;
  int read_group;
  int write_track;
  int write_row;

  always_comb begin
    read_track  = int'(surv_rd_row) / SURV_GROUPS;
    read_group  = int'(surv_rd_row) % SURV_GROUPS;
    write_track = int'(rtm_wr_row) / RTM_GROUPS;
    write_row   = int'(rtm_wr_row) % RTM_GROUPS;
  end

  // A read must be the job's next group, written in an earlier cycle and
  // not yet overwritten by step 4g + 128.
  logic read_ok;
  logic write_ok;
  logic release_ok;
  logic raise_ok;

  always_comb begin
    read_ok = 1'b1;
    if (surv_rd_en) begin
      read_ok = read_track < TPL;
      if (read_ok) begin
        read_ok = reads_left[read_track] > 0 && read_group == next_read[read_track] % SURV_GROUPS
            && 4 * next_read[read_track] + 3 < steps[read_track]
            && steps[read_track] <= 4 * next_read[read_track] + SURV_STEPS;
      end
    end
    write_ok = 1'b1;
    if (rtm_wr_en) begin
      write_ok = write_track < TPL;
      if (write_ok) begin
        write_ok = writes_left[write_track] > 0 && !(sova_restart_s0 && slot == write_track)
            && write_row == next_write[write_track] % RTM_GROUPS
            && released[write_track] >= 4 * (next_write[write_track] - RTM_GROUPS + 1);
      end
    end
    release_ok = 1'b1;
    if (release_due) begin
      release_ok = rtm_release && int'(rtm_release_index) == (count_now - RELEASE_LAG) % 64
          && released[slot] == count_now - RELEASE_LAG
          && row_group[slot][((count_now-RELEASE_LAG)/4)%RTM_GROUPS] == (count_now - RELEASE_LAG) / 4;
    end else begin
      release_ok = !rtm_release;
    end
    raise_ok = tbk_raise == raise_due;
    if (raise_due) begin
      raise_ok = raise_ok && reads_left[slot] == 0 && writes_left[slot] == 0;
    end
  end

  // checker state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 2'd0;
      ordered <= 1'b0;
      acs_track_q <= 2'd0;
      for (int t = 0; t < TPL; t++) begin
        steps[t] <= 0;
        reads_left[t] <= 0;
        writes_left[t] <= 0;
        next_read[t] <= 0;
        next_write[t] <= 0;
        released[t] <= 0;
        pre_step[t] <= -1;
        for (int r = 0; r < RTM_GROUPS; r++) row_group[t][r] <= -1;
      end
      pre_due_q <= 2'b00;
    end else begin
      pre_due_q <= {pre_due_q[0], pre_due};
      if (settled != 2'd2) settled <= settled + 2'd1;
      acs_track_q <= acs_track;
      if (settled != 2'd0 && acs_track == acs_track_q + 2'd1) ordered <= 1'b1;
      if (surv_rd_en && read_track < TPL) begin
        reads_left[read_track] <= reads_left[read_track] - 1;
        next_read[read_track]  <= next_read[read_track] - 1;
      end
      if (rtm_wr_en && write_track < TPL) begin
        writes_left[write_track] <= writes_left[write_track] - 1;
        next_write[write_track] <= next_write[write_track] - 1;
        row_group[write_track][write_row] <= next_write[write_track];
      end
      if (release_due) released[slot] <= released[slot] + 1;
      if (slot_used) begin
        steps[slot] <= count_now + (step_now ? 1 : 0);
        if (sova_restart_s0) begin
          reads_left[slot] <= 0;
          writes_left[slot] <= 0;
          released[slot] <= 0;
          pre_step[slot] <= -1;
          for (int r = 0; r < RTM_GROUPS; r++) row_group[slot][r] <= -1;
        end
        if (step_now && acs_flags[FLAG_PRE]) pre_step[slot] <= count_now;
        if (raise_due) begin
          next_read[slot]   <= count_now / 4;
          reads_left[slot]  <= JOB_GROUPS;
          next_write[slot]  <= count_now / 4 - (JOB_GROUPS - OUT_GROUPS);
          writes_left[slot] <= OUT_GROUPS;
        end
      end
    end
  end

  // Slot order of the input and output words. The stages in front fill
  // with slot 0 after reset, so the input order holds from its first step.
  property p_acs_slot_order;
    @(posedge clk) disable iff (!rst_n) ordered |-> acs_track == $past(
        acs_track
    ) + 2'd1;
  endproperty

  property p_sova_slot_order;
    @(posedge clk) disable iff (!rst_n) settled == 2'd2 |-> sova_track == $past(
        acs_track, 2
    );
  endproperty

  property p_release_output;
    @(posedge clk) disable iff (!rst_n) settled == 2'd2 |-> sova_valid == $past(
        release_due, 2
    );
  endproperty

  property p_job_reads_done;
    @(posedge clk) disable iff (!rst_n)
    rtm_wr_en && write_track < TPL && writes_left[write_track] == 1 |->
        reads_left[write_track] == 0;
  endproperty

  a_acs_slot_order :
  assert property (p_acs_slot_order);

  // FLAG_PRE leaves with the decision of the step that carried it, and only
  // there, as long as the next one is at least RELEASE_LAG steps later
  a_pre_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled == 2'd2 && sova_valid |-> sova_flags[FLAG_PRE] == pre_due_q[1])
  else $error("FLAG_PRE on the wrong decision of track %0d", sova_track);
  c_pre_release :
  cover property (@(posedge clk) disable iff (!rst_n) sova_valid && sova_flags[FLAG_PRE]);

  a_sova_slot_order :
  assert property (p_sova_slot_order);

  // exactly one decision per step, two cycles after step j + L, in order
  a_release_rule :
  assert property (@(posedge clk) disable iff (!rst_n) release_ok);

  a_release_output :
  assert property (p_release_output);

  // a job at every 32nd step from step 79, never over a waiting one
  a_job_raise :
  assert property (@(posedge clk) disable iff (!rst_n) raise_ok);

  // survivor reads in job order, never of a missing or overwritten step
  a_survivor_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_ok);

  // retiming writes in job order, never over a decision still to leave, and
  // none of a job whose track restarts in this cycle or earlier
  a_retiming_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_ok);

  // a finished job has no read left over
  a_job_reads_done :
  assert property (p_job_reads_done);

endmodule

bind rft_sova_back rft_chk_sova_back #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_sova_back (
    .clk(clk),
    .rst_n(rst_n),
    .acs_valid(acs_valid),
    .acs_track(acs_track),
    .acs_flags(acs_flags),
    .sova_restart_s0(sova_restart_s0),
    .tbk_raise(tbk_raise),
    .surv_rd_en(surv_rd_en),
    .surv_rd_row(surv_rd_row),
    .rtm_wr_en(rtm_wr_en),
    .rtm_wr_row(rtm_wr_row),
    .rtm_release(rtm_release),
    .rtm_release_index(rtm_release_index),
    .sova_valid(sova_valid),
    .sova_track(sova_track),
    .sova_flags(sova_flags)
);

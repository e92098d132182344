// Cover points of the servo test plan, from the servo stream and the
// register port
module rft_tb_servo_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [17:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic [63:0] m_servo_tdata,
    input logic        m_servo_tvalid,
    input logic        m_servo_tready
);
  `include "rft_servo.vh"

  localparam int StepSearchToLock = 0;
  localparam int StepLockToSearch = 1;

  // sampled values
  int speed_field;
  int lock_step;
  int state_read;
  int d_read;
  int direction;
  int overflow_head;
  int word_kind;
  bit locked[SRV_HEADS];
  bit enabled[SRV_HEADS];

  // SPEED is the A-to-C interval in cycles, 33,333 / v at v m/s. The bins
  // are the speed bands in which the pitch's D is settled: D = 0 above
  // 6.5 m/s, 1 from 3.3 to 5.2, 2 from 1.6 to 2.6, 3 below 1.3.
  covergroup cg_srv_record;
    cp_speed: coverpoint speed_field {
      bins band_d0 = {[2700 : 5128]};
      bins band_d1 = {[6411 : 10101]};
      bins band_d2 = {[12821 : 20833]};
      bins band_d3 = {[25641 : 34000]};
    }
  endgroup

  covergroup cg_srv_bad;
    cp_bad: coverpoint lock_step {bins bad_frame = {0};}
  endgroup

  covergroup cg_srv_lock;
    cp_step: coverpoint lock_step {
      bins search_to_lock = {StepSearchToLock}; bins lock_to_search = {StepLockToSearch};
    }
  endgroup

  covergroup cg_srv_status;
    cp_state: coverpoint state_read {
      bins disabled = {SRV_ST_OFF}; bins search = {SRV_ST_SEARCH}; bins lock = {SRV_ST_LOCK};
    }
    cp_d: coverpoint d_read {bins d[] = {[0 : SRV_D_MAX]};}
  endgroup

  covergroup cg_srv_direction;
    cp_direction: coverpoint direction {bins forward = {0}; bins reverse = {1};}
  endgroup

  covergroup cg_srv_overflow;
    cp_head: coverpoint overflow_head {bins head[] = {[0 : SRV_HEADS - 1]};}
  endgroup

  covergroup cg_srv_word;
    cp_word: coverpoint word_kind {bins clean = {0}; bins erased = {1};}
  endgroup

  cg_srv_record    record_cov = new();
  cg_srv_bad       bad_cov = new();
  cg_srv_lock      lock_cov = new();
  cg_srv_status    status_cov = new();
  cg_srv_direction direction_cov = new();
  cg_srv_overflow  overflow_cov = new();
  cg_srv_word      word_cov = new();

  // records: speed of good frames, bad frames, and the lock steps of a head
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (locked[h]) locked[h] = 1'b0;
    end else if (m_servo_tvalid && m_servo_tready) begin
      automatic int h = int'(m_servo_tdata[SRV_REC_HEAD_LSB+:SRV_HEAD_W]);
      if (!m_servo_tdata[SRV_REC_BAD] && m_servo_tdata[SRV_REC_LOCK]) begin
        speed_field = int'(m_servo_tdata[SRV_REC_SPEED_LSB+:SRV_SPEED_W]);
        record_cov.sample();
      end
      if (m_servo_tdata[SRV_REC_BAD]) begin
        lock_step = 0;
        bad_cov.sample();
      end
      if (m_servo_tdata[SRV_REC_LOCK] && !locked[h]) begin
        lock_step = StepSearchToLock;
        lock_cov.sample();
      end
      if (!m_servo_tdata[SRV_REC_LOCK] && locked[h]) begin
        lock_step = StepLockToSearch;
        lock_cov.sample();
      end
      locked[h] = m_servo_tdata[SRV_REC_LOCK];
    end
  end

  // servo register accesses: directions at enable, state and D, drops by
  // head (the head's OVERFLOW status bit) and LPOS words
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (enabled[h]) enabled[h] = 1'b0;
    end else if (psel && penable && pready && !pslverr && paddr[17:14] == BLOCK_SERVO) begin
      automatic int h = int'(paddr[13:12]);
      if (pwrite && paddr[11:0] == R_SRV_CTRL) begin
        if (pwdata[F_SRV_ENABLE] && !enabled[h]) begin
          direction = int'(pwdata[F_SRV_REVERSE]);
          direction_cov.sample();
          locked[h] = 1'b0;
        end
        enabled[h] = pwdata[F_SRV_ENABLE];
      end
      if (!pwrite && paddr[11:0] == R_SRV_STATUS) begin
        state_read = int'(prdata[1:0]);
        d_read = int'(prdata[3:2]);
        status_cov.sample();
      end
      if (!pwrite && paddr[11:0] == R_SRV_IRQ_STATUS && prdata[SRV_IRQ_OVERFLOW]) begin
        overflow_head = h;
        overflow_cov.sample();
      end
      if (!pwrite && paddr[11:0] == R_SRV_LPOS_WORD && prdata[29]) begin
        word_kind = int'(prdata[28]);
        word_cov.sample();
      end
    end
  end
endmodule

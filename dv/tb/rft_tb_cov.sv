// Cover points of the top-level test plan. make coverage reads the bins from
// the coverage data, because get_coverage() returns 0 in Verilator.

// register writes, track resets, saturated counters, the output stream's
// flags and backpressure, and the test plan of every track of a phase
module rft_tb_cov #(
    parameter integer NUM_LANES = 8,
    parameter integer TRACKS_PER_LANE = 4
) (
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
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [31:0] m_axis_tuser,
    input logic        irq
);
  `include "rft_defs.vh"
  `include "rft_regmap.vh"

  localparam integer NT = NUM_LANES * TRACKS_PER_LANE;
  localparam logic [3:0] GlobalBlock = 4'd8;

  // sampled values
  logic [11:0] write_offset;
  int          reset_kind;
  int          saturated_code;
  int          flag;
  int          plan_rate;
  int          plan_speed;
  int          plan_skew;
  int          plan_role;
  int          plan_ready;
  bit          plan_loops;
  bit          plan_euclid;
  bit          enabled        [NT];
  bit          write_enabled  [NT];

  localparam int ResetBlock = 0;
  localparam int ResetEnable = 1;
  localparam int ResetWriteEnable = 2;
  localparam int ResetContext = 3;
  localparam int ResetPhaseLoad = 4;
  localparam int ResetSectorArm = 5;

  localparam int FlagSync = 0;
  localparam int FlagResync = 1;
  localparam int FlagUnsync = 2;
  localparam int FlagTimeout = 3;
  localparam int FlagOverflow = 4;
  localparam int FlagErase = 5;
  localparam int FlagCorrected = 6;
  localparam int FlagParityFail = 7;
  localparam int FlagStall = 8;
  localparam int FlagIrq = 9;

  covergroup cg_track_write;
    cp_register: coverpoint write_offset {
      bins ctrl = {R_TRK_CTRL};
      bins bit_period = {R_TRK_BIT_PERIOD};
      bins start_phase = {R_TRK_START_PHASE};
      bins phase_step = {R_TRK_PHASE_STEP};
      bins irq_status = {R_TRK_IRQ_STATUS};
      bins irq_enable = {R_TRK_IRQ_ENABLE};
      bins fe_dc = {R_FE_DC};
      bins fe_asym = {R_FE_ASYM};
      bins fe_ta = {R_FE_TA};
      bins fe_dropout = {R_FE_DROPOUT};
      bins agc_cfg = {R_AGC_CFG};
      bins agc_loop = {R_AGC_LOOP};
      bins itr_loop = {R_ITR_LOOP};
      bins itr_slip = {R_ITR_SLIP};
      bins eq_cfg = {R_EQ_CFG};
      bins det_cfg = {R_DET_CFG};
      bins det_target = {R_DET_TARGET};
      bins stat_cfg = {R_STAT_CFG};
      bins sync_pattern = {R_SYNC_PATTERN};
      bins sync_cfg = {R_SYNC_CFG};
      bins resync_pattern = {R_RESYNC_PATTERN};
      bins resync_cfg = {R_RESYNC_CFG};
      bins sector_cfg = {R_SECTOR_CFG};
      bins sector_cfg2 = {R_SECTOR_CFG2};
      bins pre_cfg = {R_PRE_CFG};
      bins pre_search = {R_PRE_SEARCH};
      bins wr_cfg = {R_WR_CFG};
      bins wr_period = {R_WR_PERIOD};
      bins count = {[R_COUNT_BASE : R_COUNT_BASE + 12'h03C]};
      bins fir_coef = {[R_FIR_COEF_BASE : R_FIR_COEF_BASE + 12'h034]};
      bins det_stage_p1 = {R_DET_STAGE_P1};
      bins det_stage_p2 = {R_DET_STAGE_P2};
      bins det_stage_add = {R_DET_STAGE_ADD};
      bins det_stage_weight = {R_DET_STAGE_WEIGHT};
      bins det_stage_tb0 = {R_DET_STAGE_TB0};
      bins det_stage_tb1 = {R_DET_STAGE_TB1};
      bins det_commit = {R_DET_COMMIT};
    }
  endgroup

  covergroup cg_global_write;
    cp_register: coverpoint write_offset {
      bins out_cfg = {R_GLB_OUT_CFG};
      bins irq_status = {R_GLB_IRQ_STATUS};
      bins irq_enable = {R_GLB_IRQ_ENABLE};
      bins overflow_count = {R_GLB_OVERFLOW_COUNT};
      bins ppp_cfg = {R_GLB_PPP_CFG};
      bins ppp_event = {[R_GLB_PPP_EVENT_BASE : R_GLB_PPP_EVENT_BASE + 12'h01C]};
    }
  endgroup

  covergroup cg_reset;
    cp_kind: coverpoint reset_kind {
      bins block = {ResetBlock};
      bins enable_low = {ResetEnable};
      bins write_enable_low = {ResetWriteEnable};
      bins contexts = {ResetContext};
      bins phase_load = {ResetPhaseLoad};
      bins sector_arm = {ResetSectorArm};
    }
  endgroup

  covergroup cg_saturate;
    cp_code: coverpoint saturated_code {bins code[] = {[0 : EVT_W - 1]};}
  endgroup

  covergroup cg_stream;
    cp_flag: coverpoint flag {
      bins sync = {FlagSync};
      bins resync = {FlagResync};
      bins unsync = {FlagUnsync};
      bins timeout = {FlagTimeout};
      bins overflow = {FlagOverflow};
      bins erase = {FlagErase};
      bins corrected = {FlagCorrected};
      bins parity_fail = {FlagParityFail};
      bins backpressure = {FlagStall};
      bins irq = {FlagIrq};
    }
  endgroup

  covergroup cg_plan;
    cp_rate: coverpoint plan_rate {
      bins rate_20 = {20};
      bins rate_21_34 = {[21 : 34]};
      bins rate_35 = {35};
      bins rate_36_49 = {[36 : 49]};
      bins rate_50 = {50};
      bins rate_51_64 = {[51 : 64]};
      bins rate_65 = {65};
      bins rate_66_77 = {[66 : 77]};
      bins rate_78 = {78};
      bins rate_79 = {79};
      bins rate_80 = {80};
    }
    cp_speed: coverpoint plan_speed {
      bins minus_1pct = {-10};
      bins slow = {[-9 : -1]};
      bins nominal = {0};
      bins fast = {[1 : 9]};
      bins plus_1pct = {10};
    }
    cp_skew: coverpoint plan_skew {
      bins none = {0};
      bins up_to_20 = {[1 : 20]};
      bins up_to_40 = {[21 : 40]};
      bins up_to_60 = {[41 : 60]};
      bins up_to_64 = {[61 : 64]};
    }
    cp_role: coverpoint plan_role {bins off = {0}; bins data = {1}; bins noise = {2};}
    cp_ready: coverpoint plan_ready {
      bins always_ready = {0}; bins random_low = {1}; bins periodic_low = {2};
    }
    cp_loops: coverpoint plan_loops;
    cp_euclid: coverpoint plan_euclid;
    x_rate_loops: cross cp_rate, cp_loops;
    x_rate_euclid: cross cp_rate, cp_euclid;
  endgroup

  cg_track_write  track_write_cov = new();
  cg_global_write global_write_cov = new();
  cg_reset        reset_cov = new();
  cg_saturate     saturate_cov = new();
  cg_stream       stream_cov = new();
  cg_plan         plan_cov = new();

  // one data or noise track of a phase, from the testbench's plan
  function automatic void sample_track(int role, real rate, real speed_offset, int skew,
                                       int ready_mode, bit loops, bit euclid);
    plan_role   = role;
    plan_rate   = int'(rate);
    plan_speed  = int'(speed_offset * 1000.0);
    plan_skew   = skew;
    plan_ready  = ready_mode;
    plan_loops  = loops;
    plan_euclid = euclid;
    plan_cov.sample();
  endfunction

  // accepted register accesses
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (enabled[g]) begin
        enabled[g] = 1'b0;
        write_enabled[g] = 1'b0;
      end
    end else if (psel && penable && pready && !pslverr) begin
      automatic int lane = int'(paddr[17:14]);
      automatic int slot = int'(paddr[13:12]);
      automatic int g = lane * TRACKS_PER_LANE + slot;
      write_offset = paddr[11:0];
      if (pwrite && paddr[17:14] == GlobalBlock) global_write_cov.sample();
      else if (pwrite && lane < NUM_LANES && slot < TRACKS_PER_LANE) begin
        track_write_cov.sample();
        if (paddr[11:0] == R_TRK_CTRL) begin
          if (enabled[g] && !pwdata[F_CTRL_ENABLE]) sample_reset(ResetEnable);
          if (write_enabled[g] && !pwdata[F_CTRL_WRITE_EN]) sample_reset(ResetWriteEnable);
          if (pwdata[F_CTRL_CTX_RESET]) sample_reset(ResetContext);
          if (pwdata[F_CTRL_PHASE_LOAD]) sample_reset(ResetPhaseLoad);
          if (pwdata[F_CTRL_SECTOR_ARM]) sample_reset(ResetSectorArm);
          enabled[g] = pwdata[F_CTRL_ENABLE];
          write_enabled[g] = pwdata[F_CTRL_WRITE_EN];
        end
      end else if (!pwrite && lane < NUM_LANES && slot < TRACKS_PER_LANE
                   && paddr[11:0] >= R_COUNT_BASE && paddr[11:0] < R_COUNT_BASE + 12'h040
                   && prdata[7:0] == 8'hFF) begin
        saturated_code = int'(paddr[5:2]);
        saturate_cov.sample();
      end
    end
  end

  function automatic void sample_reset(int kind);
    reset_kind = kind;
    reset_cov.sample();
  endfunction

  // a block reset while any track runs
  always @(negedge rst_n) begin
    automatic bit running = 1'b0;
    foreach (enabled[g]) running |= enabled[g];
    if (running) sample_reset(ResetBlock);
  end

  // output stream
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axis_tvalid && !m_axis_tready) sample_flag(FlagStall);
      if (irq) sample_flag(FlagIrq);
      if (m_axis_tvalid && m_axis_tready) begin
        if (m_axis_tuser[24]) sample_flag(FlagSync);
        if (m_axis_tuser[25]) sample_flag(FlagResync);
        if (m_axis_tuser[30]) sample_flag(FlagUnsync);
        if (m_axis_tuser[29]) sample_flag(FlagTimeout);
        if (m_axis_tuser[28]) sample_flag(FlagOverflow);
        if (m_axis_tuser[23:20] != 4'h0) sample_flag(FlagErase);
        if (m_axis_tuser[27:26] == 2'd2) sample_flag(FlagCorrected);
        if (m_axis_tuser[27:26] == 2'd1) sample_flag(FlagParityFail);
      end
    end
  end

  function automatic void sample_flag(int which);
    flag = which;
    stream_cov.sample();
  endfunction
endmodule

// every event code of every track, as it reaches the counters, and a loss of
// sync followed by a found resync or sync mark on the same track
module rft_tb_cov_events #(
    parameter integer TRACKS_PER_LANE = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [TRACKS_PER_LANE*16-1:0] cnt_event
);
  `include "rft_defs.vh"

  int event_code;
  int sync_step;
  bit lost[TRACKS_PER_LANE];

  covergroup cg_event;
    cp_code: coverpoint event_code {bins code[] = {[0 : EVT_W - 1]};}
  endgroup

  covergroup cg_sync;
    cp_step: coverpoint sync_step {bins lost = {0}; bins regained = {1};}
  endgroup

  cg_event event_cov = new();
  cg_sync  sync_cov = new();

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (lost[t]) lost[t] = 1'b0;
    end else begin
      for (int t = 0; t < TRACKS_PER_LANE; t++) begin
        for (int e = 0; e < EVT_W; e++) begin
          if (cnt_event[16*t+e]) begin
            event_code = e;
            event_cov.sample();
          end
        end
        if (cnt_event[16*t+EVT_LOSS_OF_SYNC]) begin
          lost[t]   = 1'b1;
          sync_step = 0;
          sync_cov.sample();
        end else if (lost[t] && (cnt_event[16*t+EVT_RESYNC_FOUND]
                                 || cnt_event[16*t+EVT_SYNC_FOUND])) begin
          lost[t]   = 1'b0;
          sync_step = 1;
          sync_cov.sample();
        end
      end
    end
  end
endmodule

// The gate-level netlist has no counter block to bind into.
`ifndef RFT_TB_PORTS_ONLY
bind rft_lregs_count rft_tb_cov_events #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_cov_events (
    .clk      (clk),
    .rst_n    (rst_n),
    .cnt_event(cnt_event)
);
`endif

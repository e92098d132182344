// Servo frame and LPOS testbench: replays stripe visits of four heads and
// checks every frame close, LPOS word and status change against the case
`timescale 1ns / 1ps

module tb_servo_frame;

  localparam int HEADS = 4;
  localparam int TW = 23;
  localparam int PW = 21;
  localparam int PIW = 13;
  localparam int WORD_REG_W = 30;
  localparam int EXPECT_FIELDS = 13;
  localparam int MAX_REPORTS = 20;
  localparam int WATCHDOG_MARGIN = 1000;
  localparam int CLOSE_LATENCY = 4;
  localparam int WORD_LATENCY = 5;
  localparam int STATUS_LATENCY = 4;
  localparam real HALF_PERIOD = 1.5;

  // unit ports
  logic                        clk;
  logic                        rst_n;
  logic [                 1:0] pulse_head;
  logic                        pulse_active;
  logic [                15:0] pulse_now;
  logic                        pulse_stripe_valid;
  logic [              TW-1:0] pulse_stripe_time;
  logic [           HEADS-1:0] srv_enable;
  logic [           HEADS-1:0] srv_reverse;
  logic [       HEADS*PIW-1:0] srv_pitch_init;
  logic [         HEADS*4-1:0] srv_loss_count;
  logic [         HEADS*6-1:0] srv_lpos_thr;
  logic [         HEADS*8-1:0] srv_sync;
  logic                        frm_close;
  logic [                 1:0] frm_close_head;
  logic                        frm_bad;
  logic                        frm_lock;
  logic                        frm_loss;
  logic [              TW-1:0] frm_n1;
  logic [              TW-1:0] frm_d1;
  logic [              TW-1:0] frm_n2;
  logic [              TW-1:0] frm_d2;
  logic                        frm_lpos_bit;
  logic                        frm_lpos_erased;
  logic [         HEADS*2-1:0] frm_state;
  logic [         HEADS*2-1:0] frm_d;
  logic [        HEADS*PW-1:0] frm_pitch;
  logic [       HEADS*PIW-1:0] frm_pitch_int;
  logic                        lpos_word_event;
  logic [                 1:0] lpos_word_head;
  logic                        lpos_word_erased;
  logic [HEADS*WORD_REG_W-1:0] lpos_word;

  rft_srv_frame u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .pulse_head(pulse_head),
      .pulse_active(pulse_active),
      .pulse_now(pulse_now),
      .pulse_stripe_valid(pulse_stripe_valid),
      .pulse_stripe_time(pulse_stripe_time),
      .srv_reverse(srv_reverse),
      .srv_pitch_init(srv_pitch_init),
      .srv_loss_count(srv_loss_count),
      .srv_lpos_thr(srv_lpos_thr),
      .frm_close(frm_close),
      .frm_close_head(frm_close_head),
      .frm_bad(frm_bad),
      .frm_lock(frm_lock),
      .frm_loss(frm_loss),
      .frm_n1(frm_n1),
      .frm_d1(frm_d1),
      .frm_n2(frm_n2),
      .frm_d2(frm_d2),
      .frm_lpos_bit(frm_lpos_bit),
      .frm_lpos_erased(frm_lpos_erased),
      .frm_state(frm_state),
      .frm_d(frm_d),
      .frm_pitch(frm_pitch),
      .frm_pitch_int(frm_pitch_int)
  );

  rft_srv_lpos u_lpos (
      .clk(clk),
      .rst_n(rst_n),
      .srv_enable(srv_enable),
      .srv_reverse(srv_reverse),
      .srv_sync(srv_sync),
      .frm_close(frm_close),
      .frm_close_head(frm_close_head),
      .frm_lock(frm_lock),
      .frm_loss(frm_loss),
      .frm_lpos_bit(frm_lpos_bit),
      .frm_lpos_erased(frm_lpos_erased),
      .lpos_word_event(lpos_word_event),
      .lpos_word_head(lpos_word_head),
      .lpos_word_erased(lpos_word_erased),
      .lpos_word(lpos_word)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // case
  string casedir;
  int stim_fd;
  int expect_fd;
  int total_cycles;
  int total_visits;
  int stim_visit[$];
  int stim_head[$];
  int stim_kind[$];
  int stim_value[$];
  typedef logic [EXPECT_FIELDS-1:0][31:0] expect_line_t;
  expect_line_t close_queue[HEADS][$];
  expect_line_t word_queue[HEADS][$];
  expect_line_t status_queue[HEADS][$];

  // per-head drive state and the visit each cycle carried
  logic active[HEADS];
  int count[HEADS];
  int visit_of_cycle[8];
  int head_of_cycle[8];
  logic [1:0] state_seen[HEADS];
  logic [1:0] d_seen[HEADS];
  logic [PW-1:0] pitch_seen[HEADS];

  // results
  int mismatches;
  int closes_checked;
  int sums_checked;
  int words_checked;
  int status_checked;

  task automatic report(input string text);
    mismatches++;
    if (mismatches <= MAX_REPORTS) $display("mismatch: %s", text);
  endtask

  `include "rft_unit_case.svh"

  // settings of each head, then the stripe and the expected lines
  task automatic read_case();
    int fields;
    logic [31:0] value[5];
    expect_line_t line;
    open_case();
    if (total_cycles % HEADS != 0) fail("config.txt names a case length that is not whole visits");
    total_visits = total_cycles / HEADS;
    for (int h = 0; h < HEADS; h++) begin
      for (int i = 0; i < 5; i++) config_next(value[i]);
      srv_reverse[h] = value[0][0];
      srv_pitch_init[h*PIW+:PIW] = value[1][PIW-1:0];
      srv_loss_count[h*4+:4] = value[2][3:0];
      srv_lpos_thr[h*6+:6] = value[3][5:0];
      srv_sync[h*8+:8] = value[4][7:0];
    end
    if (config_words.size() != 0) fail("config.txt holds more settings than the heads take");

    while ($fscanf(
        stim_fd, "%h", value[0]
    ) == 1) begin
      fields = 1;
      for (int i = 1; i < 4; i++) fields += $fscanf(stim_fd, "%h", value[i]);
      if (fields != 4) fail("stim.txt line is not parsed");
      stim_visit.push_back(int'(value[0]));
      stim_head.push_back(int'(value[1]));
      stim_kind.push_back(int'(value[2]));
      stim_value.push_back(int'(value[3]));
    end
    if (!$feof(stim_fd)) fail("stim.txt holds a word that is not hex");
    $fclose(stim_fd);

    while ($fscanf(
        expect_fd, "%h", line[0]
    ) == 1) begin
      fields = 1;
      for (int i = 1; i < EXPECT_FIELDS; i++) fields += $fscanf(expect_fd, "%h", line[i]);
      if (fields != EXPECT_FIELDS) fail("expect.txt line is not parsed");
      case (line[0])
        0: close_queue[line[2]].push_back(line);
        1: word_queue[line[2]].push_back(line);
        2: status_queue[line[2]].push_back(line);
        default: fail("expect.txt line of unknown kind");
      endcase
    end
    if (!$feof(expect_fd)) fail("expect.txt holds a word that is not hex");
    $fclose(expect_fd);
  endtask

  // frame close of the visit four cycles back
  task automatic check_close(input int cycle);
    expect_line_t line;
    int visit;
    int head;
    visit = visit_of_cycle[(cycle-CLOSE_LATENCY)%8];
    head  = head_of_cycle[(cycle-CLOSE_LATENCY)%8];
    if (frm_close_head !== 2'(head))
      report($sformatf("cycle %0d: close head %0d", cycle, frm_close_head));
    if (frm_close !== 1'b1) return;
    if (close_queue[head].size() == 0) begin
      report($sformatf("head %0d: close at visit %0d that the model does not make", head, visit));
      return;
    end
    line = close_queue[head].pop_front();
    closes_checked++;
    if (line[1] != visit || frm_bad !== line[3][0] || frm_lock !== line[4][0] || frm_loss !== line[5][0] ||
        frm_lpos_bit !== line[11][0] || frm_lpos_erased !== line[12][0]) begin
      report($sformatf(
             "head %0d: close at visit %0d bad %0d lock %0d loss %0d bit %0d erased %0d, expected visit %0d bad %0d lock %0d loss %0d bit %0d erased %0d",
             head,
             visit,
             frm_bad,
             frm_lock,
             frm_loss,
             frm_lpos_bit,
             frm_lpos_erased,
             line[1],
             line[3][0],
             line[4][0],
             line[5][0],
             line[11][0],
             line[12][0]
             ));
    end
    if (line[6][0]) begin
      sums_checked++;
      if (frm_n1 !== line[7][TW-1:0] || frm_d1 !== line[8][TW-1:0] || frm_n2 !== line[9][TW-1:0] ||
          frm_d2 !== line[10][TW-1:0]) begin
        report($sformatf(
               "head %0d visit %0d: sums %h %h %h %h, expected %h %h %h %h",
               head,
               visit,
               frm_n1,
               frm_d1,
               frm_n2,
               frm_d2,
               line[7],
               line[8],
               line[9],
               line[10]
               ));
      end
    end
  endtask

  task automatic check_word(input int cycle);
    expect_line_t line;
    int visit;
    int head;
    if (lpos_word_event !== 1'b1) return;
    visit = visit_of_cycle[(cycle-WORD_LATENCY)%8];
    head  = head_of_cycle[(cycle-WORD_LATENCY)%8];
    if (lpos_word_head !== 2'(head))
      report($sformatf("cycle %0d: word head %0d", cycle, lpos_word_head));
    if (word_queue[head].size() == 0) begin
      report($sformatf("head %0d: LPOS word at visit %0d that the model does not find", head, visit
             ));
      return;
    end
    line = word_queue[head].pop_front();
    words_checked++;
    if (line[1] != visit || lpos_word_erased !== line[3][0] ||
        lpos_word[head*WORD_REG_W+:WORD_REG_W] !== {1'b1, line[3][0], line[4][27:0]}) begin
      report($sformatf(
             "head %0d: word at visit %0d erased %0d register %h, expected visit %0d erased %0d data %h",
             head,
             visit,
             lpos_word_erased,
             lpos_word[head*WORD_REG_W+:WORD_REG_W],
             line[1],
             line[3][0],
             line[4]
             ));
    end
  endtask

  task automatic check_status(input int cycle);
    expect_line_t line;
    int visit;
    int head;
    head  = head_of_cycle[(cycle-STATUS_LATENCY)%8];
    visit = visit_of_cycle[(cycle-STATUS_LATENCY)%8];
    for (int h = 0; h < HEADS; h++) begin
      if (frm_pitch_int[h*PIW+:PIW] !== frm_pitch[h*PW+7+:PIW])
        report($sformatf(
               "head %0d: integer pitch %h of pitch %h",
               h,
               frm_pitch_int[h*PIW+:PIW],
               frm_pitch[h*PW+:PW]
               ));
      if (frm_state[h*2+:2] === state_seen[h] && frm_d[h*2+:2] === d_seen[h] &&
          frm_pitch[h*PW+:PW] === pitch_seen[h])
        continue;
      state_seen[h] = frm_state[h*2+:2];
      d_seen[h] = frm_d[h*2+:2];
      pitch_seen[h] = frm_pitch[h*PW+:PW];
      if (h != head) begin
        report($sformatf(
               "cycle %0d: status of head %0d changed in the slot of head %0d", cycle, h, head));
        continue;
      end
      if (status_queue[h].size() == 0) begin
        report($sformatf(
               "head %0d: status change at visit %0d that the model does not make", h, visit));
        continue;
      end
      line = status_queue[h].pop_front();
      status_checked++;
      if (line[1] != visit || state_seen[h] !== line[3][1:0] || d_seen[h] !== line[4][1:0] ||
          pitch_seen[h] !== line[5][PW-1:0]) begin
        report($sformatf(
               "head %0d: status at visit %0d state %0d D %0d P %h, expected visit %0d state %0d D %0d P %h",
               h,
               visit,
               state_seen[h],
               d_seen[h],
               pitch_seen[h],
               line[1],
               line[3][1:0],
               line[4][1:0],
               line[5][PW-1:0]
               ));
      end
    end
  endtask

  int next_stim;

  task automatic drive(input int cycle);
    int visit;
    int head;
    visit = cycle / HEADS;
    head  = cycle % HEADS;
    pulse_stripe_valid <= 1'b0;
    pulse_stripe_time  <= '0;
    // the enable that the frame word of this head sees at its close
    srv_enable[head]   <= active[head];
    while (next_stim < stim_visit.size() && stim_visit[next_stim] == visit && stim_head[next_stim] == head) begin
      if (stim_kind[next_stim] == 0) begin
        if (stim_value[next_stim] != 0 && !active[head]) count[head] = 0;
        active[head] = stim_value[next_stim] != 0;
      end else begin
        if (!active[head])
          fail($sformatf("stripe for inactive head %0d at visit %0d", head, visit));
        pulse_stripe_valid <= 1'b1;
        pulse_stripe_time  <= stim_value[next_stim][TW-1:0];
      end
      next_stim++;
    end
    if (next_stim < stim_visit.size() &&
        (stim_visit[next_stim] < visit || stim_visit[next_stim] == visit && stim_head[next_stim] < head))
      fail("stim.txt is not in visit order");
    pulse_head <= 2'(head);
    pulse_active <= active[head];
    pulse_now <= 16'(count[head]);
    visit_of_cycle[cycle%8] = visit;
    head_of_cycle[cycle%8]  = head;
    if (active[head]) count[head]++;
  endtask

  initial begin
    rst_n = 1'b0;
    pulse_head = '0;
    pulse_active = 1'b0;
    pulse_now = '0;
    pulse_stripe_valid = 1'b0;
    pulse_stripe_time = '0;
    srv_enable = '0;
    srv_reverse = '0;
    srv_pitch_init = '0;
    srv_loss_count = '0;
    srv_lpos_thr = '0;
    srv_sync = '0;
    mismatches = 0;
    closes_checked = 0;
    sums_checked = 0;
    words_checked = 0;
    status_checked = 0;
    next_stim = 0;
    for (int h = 0; h < HEADS; h++) begin
      active[h] = 1'b0;
      count[h] = 0;
      state_seen[h] = '0;
      d_seen[h] = '0;
      pitch_seen[h] = '0;
    end
    read_case();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < total_cycles + 8; cycle++) begin
      @(negedge clk);
      // Only outputs of the case's own visits are checked, not those of the
      // inactive visits that flush the pipeline at the end.
      if (cycle >= CLOSE_LATENCY && cycle - CLOSE_LATENCY < total_cycles) begin
        check_close(cycle);
        check_status(cycle);
      end
      if (cycle >= WORD_LATENCY && cycle - WORD_LATENCY < total_cycles) check_word(cycle);
      if (cycle < total_cycles) drive(cycle);
      else begin
        pulse_active <= 1'b0;
        pulse_stripe_valid <= 1'b0;
        pulse_head <= 2'(cycle % HEADS);
      end
    end

    for (int h = 0; h < HEADS; h++) begin
      if (close_queue[h].size() != 0)
        report($sformatf("head %0d: %0d closes not seen", h, close_queue[h].size()));
      if (word_queue[h].size() != 0)
        report($sformatf("head %0d: %0d words not seen", h, word_queue[h].size()));
      if (status_queue[h].size() != 0)
        report($sformatf("head %0d: %0d status changes not seen", h, status_queue[h].size()));
    end
    $display(
        "checks: %0d visits, %0d closes (%0d with sums), %0d LPOS words, %0d status changes, %0d mismatches",
        total_visits, closes_checked, sums_checked, words_checked, status_checked, mismatches);
    if (mismatches != 0) fail($sformatf("%0d checks differ from the model", mismatches));
    if (sums_checked == 0) fail("no good frame was checked");
    if (status_checked == 0) fail("no status change was checked");
    $display("TEST PASSED");
    $finish;
  end

  // watchdog
  initial begin
    wait (total_visits > 0);
    repeat (total_visits * HEADS + WATCHDOG_MARGIN) @(posedge clk);
    fail("watchdog: the case did not finish");
  end

endmodule

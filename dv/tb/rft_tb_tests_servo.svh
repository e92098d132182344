// Servo demodulator tests, included in rft_tb_top

localparam real SrvSampleUs = 0.012;
localparam real SrvPitchUm = 5.0;
localparam real SrvFrameUm = 200.0;
localparam int SrvDrainCycles = 64;
// about five times the rms position error at the tests' SNR
localparam real SrvPesTol = 1.0;

// per-head run state
longint srv_enable_cycle[SRV_HEADS];
longint srv_disable_cycle[SRV_HEADS];
bit srv_reverse[SRV_HEADS];
int srv_run_start[SRV_HEADS];
int srv_lpos_seen[SRV_HEADS][$];
longint srv_lpos_cycle[SRV_HEADS][$];
int fd_srv_expect;
int srv_bad_frames[SRV_HEADS];
int srv_count_base[SRV_HEADS];
int srv_noise_erasures[SRV_HEADS];
int srv_pes_outliers[SRV_HEADS];
bit srv_truth_on;
int srv_count_reads;

function automatic real srv_abs(real value);
  return (value < 0.0) ? -value : value;
endfunction

function automatic logic [17:0] srv_addr(int head, logic [11:0] offset);
  return {4'(BLOCK_SERVO), 2'(head), offset};
endfunction

function automatic real srv_pitch_samples(real speed);
  return SrvPitchUm / (speed * SrvSampleUs);
endfunction

// set-up of every test, called by init_test
function automatic void init_servo();
  for (int h = 0; h < SRV_HEADS; h++) begin
    srv[h] = new(h, 64'(seed) * 7_777_777 + 64'(h) * 1013 + 5);
    srv_kind[h] = SrvIdle;
    srv_head_data[h].delete();
    srv_head_cycle[h].delete();
    srv_lpos_seen[h].delete();
    srv_lpos_cycle[h].delete();
    srv_enable_cycle[h] = -1;
    srv_disable_cycle[h] = -1;
    srv_reverse[h] = 1'b0;
    srv_run_start[h] = 0;
    srv_bad_frames[h] = 0;
    srv_pes_outliers[h] = 0;
    srv_count_base[h] = 0;
    srv_noise_erasures[h] = 0;
  end
  srv_rec_data.delete();
  srv_rec_cycle.delete();
  srv_phase = 0;
  srv_dump = 1'b0;
  srv_truth_on = 1'b1;
  srv_count_reads = 0;
  srv_in_count = 0;
  srv_ready_rng = new(64'(seed) * 31 + 17);
  srv_ready_low_permille = 0;
  srv_stall_from.delete();
  srv_stall_to.delete();
  srv_ready_now = 1'b1;
  srv_held = 1'b0;
  fd_srv_in = 0;
  fd_srv_out = 0;
  fd_srv_ready = 0;
  fd_srv_expect = 0;
  m_servo_tready = 1'b1;
  servo_sample = '0;
  servo_frame = 1'b0;
endfunction

// servo dumps, written by the servo tests only
function automatic void open_servo_dumps();
  if (!dump_on || test_name.substr(0, 3) != "srv_") return;
  srv_dump = 1'b1;
  fd_srv_in = $fopen({case_dir, "/servo_in.txt"}, "w");
  fd_srv_out = $fopen({case_dir, "/servo_out.txt"}, "w");
  fd_srv_ready = $fopen({case_dir, "/servo_ready.txt"}, "w");
  fd_srv_expect = $fopen({case_dir, "/servo_expect.txt"}, "w");
  if (fd_srv_in == 0 || fd_srv_out == 0 || fd_srv_ready == 0 || fd_srv_expect == 0) begin
    fail($sformatf("cannot write the servo dumps in %s", case_dir));
    return;
  end
  $fdisplay(fd_srv_in, "# servo_in 64");
  $fdisplay(fd_srv_ready, "0 1");
endfunction

function automatic void close_servo_dumps();
  if (fd_srv_in != 0) begin
    $fwrite(fd_srv_in, "\n");
    $fclose(fd_srv_in);
  end
  if (fd_srv_out != 0) $fclose(fd_srv_out);
  if (fd_srv_ready != 0) $fclose(fd_srv_ready);
  if (fd_srv_expect != 0) $fclose(fd_srv_expect);
  fd_srv_in = 0;
  fd_srv_out = 0;
  fd_srv_ready = 0;
  fd_srv_expect = 0;
  for (int h = 0; h < SRV_HEADS; h++) srv[h].close_truth();
  if (srv_dump) begin
    int fd = $fopen({case_dir, "/servo_heads.txt"}, "w");
    for (int h = 0; h < SRV_HEADS; h++) begin
      $fdisplay(fd, "%0d %s %0d", h, srv_kind_name(h), srv_reverse[h]);
    end
    $fclose(fd);
  end
endfunction

function automatic string srv_kind_name(int h);
  if (srv_kind[h] == SrvPattern) return "pattern";
  return (srv_kind[h] == SrvNoise) ? "noise" : "idle";
endfunction

// readers
function automatic void srv_pattern(int h, real speed, bit reverse, real x_start);
  srv[h].set_speed(speed);
  srv[h].reverse = reverse;
  srv[h].x_start = x_start;
  srv_reverse[h] = reverse;
endfunction

// The source starts at the next multiple of four cycles, so that a reader's
// samples keep their place in a repeated run
function automatic void srv_start(int h);
  srv[h].base_cycle = cycle + 4 - (cycle % 4);
  srv_kind[h] = SrvPattern;
  if (srv_dump && srv_truth_on) srv[h].open_truth(case_dir, 64'(seed));
endfunction

function automatic void srv_start_noise(int h);
  srv_kind[h] = SrvNoise;
endfunction

// Lateral runout and offset that keep |y| well inside the limit
function automatic void srv_motion(int h, rft_tb_rng pick);
  srv[h].y_offset = 20.0 * pick.uniform() - 10.0;
  srv[h].runout_um = 4.0 + 8.0 * pick.uniform();
  srv[h].runout_cycles = 1.5e6 + 1.5e6 * pick.uniform();
  srv[h].runout_phase = 6.283185307179586 * pick.uniform();
endfunction

task automatic srv_write_pitch(int h, real speed);
  apb_write(srv_addr(h, R_SRV_PITCH_INIT), int'(srv_pitch_samples(speed) + 0.5));
endtask

task automatic srv_enable(int h);
  logic [31:0] ctrl = 0;
  ctrl[F_SRV_ENABLE]  = 1'b1;
  ctrl[F_SRV_REVERSE] = srv_reverse[h];
  apb_write(srv_addr(h, R_SRV_CTRL), ctrl);
  srv_enable_cycle[h] = write_effect_cycle();
  srv_run_start[h] = srv_head_data[h].size();
endtask

task automatic srv_disable(int h);
  logic [31:0] ctrl = 0;
  ctrl[F_SRV_REVERSE] = srv_reverse[h];
  apb_write(srv_addr(h, R_SRV_CTRL), ctrl);
  srv_disable_cycle[h] = write_effect_cycle();
endtask

task automatic srv_wait_frames(int h, int frames, longint limit);
  while (srv[h].frames_done < frames && cycle < limit) @(posedge clk);
  check(srv[h].frames_done >= frames, $sformatf(
        "head %0d: %0d of %0d frames passed by cycle %0d", h, srv[h].frames_done, frames, cycle));
endtask

task automatic srv_wait_all(int frames, longint limit);
  for (int h = 0; h < SRV_HEADS; h++)
    if (srv_kind[h] == SrvPattern) srv_wait_frames(h, frames, limit);
endtask

// no record for SrvDrainCycles cycles with TREADY high
task automatic srv_drain();
  int quiet = 0;
  longint limit = cycle + 200000;
  srv_stall_from.delete();
  srv_stall_to.delete();
  srv_ready_low_permille = 0;
  while (quiet < SrvDrainCycles && cycle < limit) begin
    @(posedge clk);
    quiet = m_servo_tvalid ? 0 : quiet + 1;
  end
  check(quiet >= SrvDrainCycles, "the servo stream does not drain");
endtask

// registers of every head at the end, for the POST step
task automatic srv_read_end();
  logic [11:0] offsets[] = '{
      R_SRV_STATUS,
      R_SRV_PITCH,
      R_SRV_LAST_LO,
      R_SRV_LAST_HI,
      R_SRV_LPOS_WORD,
      R_SRV_IRQ_STATUS
  };
  int fd = 0;
  if (srv_dump) begin
    fd = $fopen({case_dir, "/servo_regs_end.txt"}, "w");
    $fdisplay(fd, "# servo_regs_end");
  end
  for (int h = 0; h < SRV_HEADS; h++) begin
    logic [31:0] value;
    foreach (offsets[i]) begin
      apb_read(srv_addr(h, offsets[i]), value);
      if (fd != 0) $fdisplay(fd, "%0d %0d %03h %08h", apb.setup_cycle + 1, h, offsets[i], value);
    end
    for (int e = 0; e < SRV_NUM_COUNTS; e++) begin
      apb_read(srv_addr(h, R_SRV_COUNT_BASE + 12'(4 * e)), value);
      if (fd != 0)
        $fdisplay(
            fd, "%0d %0d %03h %08h", apb.setup_cycle + 1, h, R_SRV_COUNT_BASE + 12'(4 * e), value
        );
    end
  end
  if (fd != 0) $fclose(fd);
endtask

// a Block counter through head h's address
task automatic srv_count(int h, int event_index, output int value);
  logic [31:0] data;
  apb_read(srv_addr(h, R_SRV_COUNT_BASE + 12'(4 * event_index)), data);
  check(data[31:SRV_CNT_W] == 0, $sformatf("counter %0d reads %08h", event_index, data));
  value = int'(data[SRV_CNT_W-1:0]);
  srv_count_reads++;
endtask

function automatic void srv_expect(string text);
  if (fd_srv_expect != 0) $fdisplay(fd_srv_expect, "%s", text);
endfunction

//---------------------------------------------------------------------------
// Records against the truth of the source
//---------------------------------------------------------------------------

function automatic int srv_field(logic [63:0] record, int lsb, int width);
  return int'((record >> lsb) & ((64'd1 << width) - 1));
endfunction

function automatic int srv_signed16(logic [63:0] record, int lsb);
  logic [15:0] value = record[lsb+:16];
  return int'($signed(value));
endfunction

// Frame of the truth list that a head's record k belongs to. The first
// record of a lock goes by time: its frame is the last one whose final
// stripe passed before the transfer. The later ones follow the FRAME count,
// which also steps over records the FIFO dropped.
function automatic void srv_map_records(int h, int first, int last, ref int frame_of_record[$]);
  frame_of_record.delete();
  for (int k = first; k < last; k++) begin
    logic [63:0] record = srv_head_data[h][k];
    int mapped;
    if (k > first && srv_head_data[h][k-1][SRV_REC_LOCK] && frame_of_record[$] >= 0) begin
      int step = (srv_field(
          record, SRV_REC_FRAME_LSB, SRV_FCOUNT_W
      ) - srv_field(
          srv_head_data[h][k-1], SRV_REC_FRAME_LSB, SRV_FCOUNT_W
      ) + 256) % 256;
      mapped = frame_of_record[$] + step;
    end else mapped = srv[h].frame_before(real'(srv_head_cycle[h][k]));
    frame_of_record.push_back(mapped);
  end
endfunction

// Checks of every record of a head's run against its frame: a whole frame
// is good with both samples valid, its speed and LPOS bit as written, and
// with pes_tol > 0 both samples within pes_tol um of the true offset. A
// frame with a stripe removed is bad, and so is the frame after one whose
// last burst lost a stripe inside it. Returns the number of frames between
// the first and last record that have no record.
function automatic int srv_check_run(int h, int first, int last, real pes_tol, string what);
  int frame_of_record[$];
  int missing = 0;
  int worst_pes = 0;
  srv_map_records(h, first, last, frame_of_record);
  for (int k = 0; k < frame_of_record.size(); k++) begin
    logic [63:0] record = srv_head_data[h][first+k];
    int i = frame_of_record[k];
    string where;
    if (k > 0 && i > frame_of_record[k-1] + 1) missing += i - frame_of_record[k-1] - 1;
    where = $sformatf(
        "%s: head %0d record %0d (cycle %0d, %016h)",
        what,
        h,
        first + k,
        srv_head_cycle[h][first+k],
        record
    );
    check(srv_field(record, SRV_REC_HEAD_LSB, SRV_HEAD_W) == h, {where, ": wrong head"});
    if (i < 0 || i >= srv[h].frame_index.size()) begin
      fail({where, ": no frame of the pattern before it"});
      continue;
    end
    // a frame that lost a stripe may close before its last stripe
    if (srv[h].frame_drop[i] == 0)
      check(srv[h].frame_last[i] < real'(srv_head_cycle[h][first+k]), $sformatf(
            "%s: sent before the last stripe of its frame %0d", where, srv[h].frame_index[i]));
    if (srv[h].frame_drop[i] != 0 || (i > 0 && srv[h].spoils_next(srv[h].frame_drop[i-1]))) begin
      srv_bad_frames[h]++;
      check(
          record[SRV_REC_BAD] && !record[SRV_REC_PES1_VALID] && !record[SRV_REC_PES2_VALID]
            && record[SRV_REC_LPOS_ERASED],
          $sformatf(
          "%s: frame %0d lost stripes %05h (the frame before %05h) but its record is not bad",
          where,
          srv[h].frame_index[i],
          srv[h].frame_drop[i],
          (i > 0) ? srv[h].frame_drop[i-1] : 0
          ));
    end else if (record[SRV_REC_LOCK]) begin
      real speed_true = (srv[h].frame_c1[i] > srv[h].frame_a1[i]) ?
          srv[h].frame_c1[i] - srv[h].frame_a1[i] : srv[h].frame_a1[i] - srv[h].frame_c1[i];
      real speed_seen = real'(srv_field(record, SRV_REC_SPEED_LSB, SRV_SPEED_W));
      check(!record[SRV_REC_BAD] && record[SRV_REC_PES1_VALID] && record[SRV_REC_PES2_VALID],
            $sformatf(
            "%s: whole frame %0d not good with both samples valid", where, srv[h].frame_index[i]));
      check(speed_seen > 0.99 * speed_true - 2.0 && speed_seen < 1.01 * speed_true + 2.0, $sformatf(
            "%s: speed %0.0f, A-to-C interval of the pattern %0.1f cycles",
            where,
            speed_seen,
            speed_true
            ));
      // noise can erase a bit of a whole frame; srv_check_all limits how often
      if (record[SRV_REC_LPOS_ERASED]) srv_noise_erasures[h]++;
      else
        check(record[SRV_REC_LPOS_BIT] == srv[h].frame_lpos[i], $sformatf(
              "%s: LPOS bit %0d, written %0d", where, record[SRV_REC_LPOS_BIT], srv[h].frame_lpos[i]
              ));
      // The parallel intervals A-to-C and B-to-D see the lateral motion
      // within the frame, so the bound grows by the change of the offset
      // from the frame before to the frame after.
      if (pes_tol > 0.0) begin
        real pes1 = real'(srv_signed16(record, SRV_REC_PES1_LSB)) / 256.0;
        real pes2 = real'(srv_signed16(record, SRV_REC_PES2_LSB)) / 256.0;
        real bound = pes_tol + srv_abs(srv[h].frame_y_cd[i] - srv[h].frame_y_ab[i]);
        if (i > 0) bound += srv_abs(srv[h].frame_y_ab[i] - srv[h].frame_y_cd[i-1]);
        if (i + 1 < srv[h].frame_y_ab.size())
          bound += srv_abs(srv[h].frame_y_ab[i+1] - srv[h].frame_y_cd[i]);
        // Rare outliers are counted, and srv_check_all limits how many.
        if (srv_abs(
                pes1 - srv[h].frame_y_ab[i]
            ) >= bound || srv_abs(
                pes2 - srv[h].frame_y_cd[i]
            ) >= bound) begin
          srv_pes_outliers[h]++;
          $display("%s: PES %.3f and %.3f um, true offset %.3f and %.3f um", where, pes1, pes2,
                   srv[h].frame_y_ab[i], srv[h].frame_y_cd[i]);
        end
        check(srv_abs(pes1 - srv[h].frame_y_ab[i]) < 3.0 * bound && srv_abs(
              pes2 - srv[h].frame_y_cd[i]) < 3.0 * bound, $sformatf(
              "%s: PES %.3f and %.3f um, true offset %.3f and %.3f um",
              where,
              pes1,
              pes2,
              srv[h].frame_y_ab[i],
              srv[h].frame_y_cd[i]
              ));
      end
    end
  end
  return missing;
endfunction

// Lock: the first record of a head from record index first on belongs to
// the first or second frame that passed whole after cycle from, is sent by
// the end of whole frame frames_allowed + 1, and is a good LOCK record. Its
// FRAME is 0 after an enable.
function automatic void srv_check_lock_from(int h, longint from, int first, int frames_allowed,
                                            bit frame_zero, string what);
  real           margin = 4.0 * srv_pitch_samples(srv[h].speed_at(from));
  int            whole                                                   [$];
  longint        sent;
  logic   [63:0] record;
  int            i;
  foreach (srv[h].frame_first[k]) begin
    if (srv[h].frame_first[k] >= real'(from) + margin) whole.push_back(k);
  end
  if (whole.size() <= frames_allowed + 1) begin
    fail($sformatf(
         "%s: head %0d passed %0d whole frames after cycle %0d", what, h, whole.size(), from));
    return;
  end
  if (srv_head_data[h].size() <= first) begin
    fail($sformatf("%s: head %0d sent no record after cycle %0d", what, h, from));
    return;
  end
  record = srv_head_data[h][first];
  sent = srv_head_cycle[h][first];
  i = srv[h].frame_before(real'(sent));
  check(record[SRV_REC_LOCK] && !record[SRV_REC_BAD] && (!frame_zero || srv_field(
        record, SRV_REC_FRAME_LSB, SRV_FCOUNT_W) == 0), $sformatf(
        "%s: head %0d first record %016h is not a good LOCK record%s",
        what,
        h,
        record,
        frame_zero ? " with FRAME 0" : ""
        ));
  check(real'(sent) <= srv[h].frame_first[whole[frames_allowed+1]], $sformatf(
        "%s: head %0d first record in cycle %0d, after the end of whole frame %0d (cycle %.0f)",
        what,
        h,
        sent,
        frames_allowed + 1,
        srv[h].frame_first[whole[frames_allowed+1]]
        ));
  check(i >= whole[0], $sformatf(
        "%s: head %0d first record in cycle %0d belongs to a frame that began before cycle %0d",
        what,
        h,
        sent,
        from
        ));
endfunction

function automatic void srv_check_lock(int h, int frames_allowed, string what);
  srv_check_lock_from(h, srv_enable_cycle[h], srv_run_start[h], frames_allowed, 1'b1, what);
endfunction

// LPOS words that the framer of the specification finds in the bits the
// source wrote into the frames of a head's records. A bit is erased where
// its frame lost a stripe or its record says so, and a sync pattern may
// hold one erased bit. An erased bit is shifted in as the design sends it
// (0 in a bad frame, the sign of L in a whole one), and the value of an
// erased data bit is left out of the comparison (known). Without
// with_erasures only the frames that lost a stripe are erased, and their
// bit is the 0 of a bad frame.
function automatic void srv_words_of_truth(int h, int first, int last, ref logic [27:0] words[$],
                                           ref bit erased[$], ref logic [27:0] known[$],
                                           input bit with_erasures = 1'b1);
  int         frame_of_record    [$];
  bit         window             [$];
  bit         lost               [$];
  int         shifted = 0;
  int         ignore = 0;
  logic [7:0] sync = srv[h].sync;
  words.delete();
  erased.delete();
  known.delete();
  srv_map_records(h, first, last, frame_of_record);
  foreach (frame_of_record[k]) begin
    logic [ 7:0] head_bits;
    logic [27:0] data;
    logic [27:0] data_known;
    logic [63:0] record = srv_head_data[h][first+k];
    int          sync_lost = 0;
    bit          data_lost = 1'b0;
    bit          dropped;
    bit          noisy;
    int          i = frame_of_record[k];
    if (i < 0 || i >= srv[h].frame_index.size()) continue;
    dropped = srv[h].frame_drop[i] != 0;
    noisy   = with_erasures && record[SRV_REC_LPOS_ERASED];
    if (dropped) window.push_back(1'b0);
    else if (noisy) window.push_back(record[SRV_REC_LPOS_BIT]);
    else window.push_back(srv[h].frame_lpos[i]);
    lost.push_back(dropped || noisy);
    if (window.size() > SRV_LPOS_BITS) begin
      void'(window.pop_front());
      void'(lost.pop_front());
    end
    shifted++;
    if (!record[SRV_REC_LOCK]) begin
      window.delete();
      lost.delete();
      shifted = 0;
      ignore  = 0;
      continue;
    end
    if (ignore > 0) begin
      ignore--;
      continue;
    end
    if (shifted < SRV_LPOS_BITS) continue;
    if (!srv_reverse[h]) begin
      for (int b = 0; b < 8; b++) begin
        head_bits[7-b] = window[b];
        sync_lost += lost[b];
      end
      for (int b = 0; b < SRV_WORD_W; b++) begin
        data[27-b] = window[8+b];
        data_known[27-b] = !lost[8+b];
        data_lost |= lost[8+b];
      end
    end else begin
      for (int b = 0; b < 8; b++) begin
        head_bits[b] = window[28+b];
        sync_lost += lost[28+b];
      end
      for (int b = 0; b < SRV_WORD_W; b++) begin
        data[b] = window[b];
        data_known[b] = !lost[b];
        data_lost |= lost[b];
      end
    end
    if (head_bits == sync && sync_lost <= 1) begin
      words.push_back(data);
      erased.push_back(data_lost);
      known.push_back(data_known);
      ignore = SRV_LPOS_BITS - 1;
    end
  end
endfunction

// every record of every pattern head against the truth, and the stream's
// order per head
task automatic srv_check_all(real pes_tol, string what);
  for (int h = 0; h < SRV_HEADS; h++) begin
    if (srv_kind[h] != SrvPattern) continue;
    srv_noise_erasures[h] = 0;
    srv_pes_outliers[h] = 0;
    srv_bad_frames[h] = 0;
    check(srv_head_data[h].size() > srv_run_start[h], $sformatf("%s: no record of head %0d", what, h
          ));
    check(srv_check_run(h, srv_run_start[h], srv_head_data[h].size(), pes_tol, what) == 0,
          $sformatf("%s: head %0d missed frames between its records", what, h));
    check(srv_pes_outliers[h] <= 1 + srv_head_data[h].size() / 200, $sformatf(
          "%s: head %0d has %0d PES values outside the bound in %0d records",
          what,
          h,
          srv_pes_outliers[h],
          srv_head_data[h].size()
          ));
    check(srv_noise_erasures[h] <= 1 + srv_head_data[h].size() / 10, $sformatf(
          "%s: head %0d erased the LPOS bit of %0d whole frames in %0d records",
          what,
          h,
          srv_noise_erasures[h],
          srv_head_data[h].size()
          ));
    if (srv_noise_erasures[h] > 0)
      $display(
          "%s: head %0d erased the LPOS bit of %0d whole frames in %0d records",
          what,
          h,
          srv_noise_erasures[h],
          srv_head_data[h].size()
      );
  end
endtask

task automatic srv_finish();
  srv_drain();
  srv_read_end();
  for (int h = 0; h < SRV_HEADS; h++) begin
    logic [31:0] value;
    if (srv_kind[h] != SrvPattern) continue;
    apb_read(srv_addr(h, R_SRV_COUNT_BASE + 12'(4 * SRV_EVT_FRAME)), value);
  end
endtask

//---------------------------------------------------------------------------
// Tests
//---------------------------------------------------------------------------

// frames of a run at one speed, at least five
function automatic int srv_frames_for(real speed, int frames_at_12);
  int frames = int'(real'(frames_at_12) * speed / 12.0);
  return (frames < 5) ? 5 : frames;
endfunction

// Readers of a plan: PW50 from 0.9 to 1.1 um, an isolated stripe's pulse
// peak snr times the noise rms, offset and runout, and the pitch register
// at the true pitch
task automatic srv_plan_heads(int heads_mask, real speed, int reverse_mode, real snr,
                              rft_tb_rng pick);
  for (int h = 0; h < SRV_HEADS; h++) begin
    bit reverse = (reverse_mode == 2) ? h[0] : reverse_mode[0];
    if (!heads_mask[h]) continue;
    srv_pattern(h, speed, reverse, 1000.0 + 200.0 * pick.uniform());
    srv_motion(h, pick);
    srv[h].pw50_um = 0.9 + 0.2 * pick.uniform();
    srv_set_snr(h, snr);
    srv_start(h);
    srv_write_pitch(h, speed);
  end
endtask

function automatic void srv_set_snr(int h, real snr);
  real peak = srv[h].amplitude * (1.0 - srv[h].lorentz(srv[h].stripe_um));
  srv[h].noise_rms = peak / snr;
endfunction

function automatic longint srv_limit(real speed, int frames);
  return cycle + longint'(real'(frames + 4) * 4.0 * SrvFrameUm / (speed * SrvSampleUs));
endfunction

// Block counters against the records of every head since srv_count_base,
// read through each head's address in turn
task automatic srv_check_counts(int bad, int loss, int overflow, string what);
  int count;
  int records = 0;
  for (int h = 0; h < SRV_HEADS; h++) records += srv_head_data[h].size() - srv_count_base[h];
  srv_count(srv_count_reads % SRV_HEADS, SRV_EVT_FRAME, count);
  check(count == records + overflow, $sformatf(
        "%s: FRAMES count %0d, %0d records and %0d dropped", what, count, records, overflow));
  srv_count(srv_count_reads % SRV_HEADS, SRV_EVT_BAD, count);
  check(count == bad, $sformatf("%s: BAD count %0d, expected %0d", what, count, bad));
  srv_count(srv_count_reads % SRV_HEADS, SRV_EVT_LOSS, count);
  check(count == loss, $sformatf("%s: LOSS count %0d, expected %0d", what, count, loss));
  srv_count(srv_count_reads % SRV_HEADS, SRV_EVT_OVERFLOW, count);
  check(count == overflow, $sformatf("%s: OVERFLOW count %0d, expected %0d", what, count, overflow
        ));
endtask

// Cycle positioning: returns early in cycle at_cycle, so that the next APB
// access has its setup phase in that cycle
task automatic srv_wait_cycle(longint at_cycle);
  forever begin
    #(ClockPeriod * 0.05);
    if (cycle >= at_cycle) break;
    @(posedge clk);
  end
endtask

// The stream with TREADY high and no backlog: a record made in cycle e is
// taken in cycle e + 1, and at most one record is made per cycle. The last
// record taken in cycles after from up to last, or 0
function automatic logic [63:0] srv_last_taken(longint from, longint last);
  logic [63:0] value = '0;
  foreach (srv_rec_data[k]) begin
    if (srv_rec_cycle[k] > from && srv_rec_cycle[k] <= last) value = srv_rec_data[k];
  end
  return value;
endfunction

// records taken in cycles first to last
function automatic int srv_taken_between(longint first, longint last);
  int count = 0;
  foreach (srv_rec_cycle[k]) if (srv_rec_cycle[k] >= first && srv_rec_cycle[k] <= last) count++;
  return count;
endfunction

// records of a head missing between its records from index first on, from
// the steps of FRAME
function automatic int srv_frame_gaps(int h, int first);
  int gaps = 0;
  for (int k = first + 1; k < srv_head_data[h].size(); k++) begin
    gaps += (srv_field(srv_head_data[h][k], SRV_REC_FRAME_LSB, SRV_FCOUNT_W) -
             srv_field(srv_head_data[h][k-1], SRV_REC_FRAME_LSB, SRV_FCOUNT_W) + 255) % 256;
  end
  return gaps;
endfunction

// Speed wander of 0.3% over seven frames, the amplitude at 70% from 40% of
// the run and at 115% from 70%, and a lateral step of 8 um over two frames
// at half the run, away from the centre of the band
function automatic void srv_disturb(int h, real frame_cycles, int frames);
  srv[h].wander_rel = 0.003;
  srv[h].wander_cycles = 7.0 * frame_cycles;
  srv[h].add_amplitude(longint'(0.4 * real'(frames) * frame_cycles), 0.7);
  srv[h].add_amplitude(longint'(0.7 * real'(frames) * frame_cycles), 1.15);
  srv[h].add_step(longint'(0.5 * real'(frames) * frame_cycles), longint'(2.0 * frame_cycles),
                  (srv[h].y_offset > 0.0) ? -8.0 : 8.0);
endfunction

// The heads of the mask at one speed, forward (0), reverse (1) or odd
// heads reverse (2), from enables in mid-frame, with the disturbances above:
// the lock, every record against the pattern, and the counters
task automatic test_srv_run(int heads_mask, real speed, int reverse_mode, int frames, real snr,
                            real pes_tol);
  rft_tb_rng pick = new(64'(seed) * 97 + 3);
  real frame_cycles = 4.0 * SrvFrameUm / (speed * SrvSampleUs);
  srv_plan_heads(heads_mask, speed, reverse_mode, snr, pick);
  for (int h = 0; h < SRV_HEADS; h++) srv_disturb(h, frame_cycles, frames);
  for (int h = 0; h < SRV_HEADS; h++) if (heads_mask[h]) srv_enable(h);
  srv_wait_all(frames, srv_limit(speed, frames));
  for (int h = 0; h < SRV_HEADS; h++) if (heads_mask[h]) srv_check_lock(h, 1, "lock");
  srv_drain();
  srv_check_all(pes_tol, "run");
  srv_check_counts(0, 0, 0, "run");
  for (int h = 0; h < SRV_HEADS; h++) begin
    if (!heads_mask[h])
      check(srv_head_data[h].size() == 0, $sformatf("head %0d is off but sent records", h));
  end
  srv_finish();
endtask

// Geometric speed ramp of a head, by a share of the speed per frame
function automatic longint srv_ramp(int h, longint from_cycle, real from_speed, real to_speed,
                                    real step);
  real    speed = from_speed;
  longint at = from_cycle;
  srv[h].add_speed_knot(at, speed);
  while ((to_speed < from_speed) ? speed > to_speed : speed < to_speed) begin
    at += longint'(4.0 * SrvFrameUm / (speed * SrvSampleUs));
    speed = (to_speed < from_speed) ? speed / (1.0 + step) : speed * (1.0 + step);
    if ((to_speed < from_speed) ? speed < to_speed : speed > to_speed) speed = to_speed;
    srv[h].add_speed_knot(at, speed);
  end
  return at;
endfunction

// Speed ramps across every change of D, by 3% of the speed a frame, which
// a tape accelerating at 200 m/s^2 reaches at 1.25 m/s. In the short form
// heads 0 to 3 go down and back up across 5.2 and 6.5 m/s (head 0), 2.6 and
// 3.3 m/s (head 1, reverse) and 1.3 and 1.6 m/s (heads 2 and 3, head 3 in
// reverse). In the full form every head ramps from 12 to 1.25 m/s and back.
// The state is read twice a frame at 12 m/s, and D must keep the pitch
// within the band of the rule, 32 to 80 samples over 2^D, widened for the
// lag of the tracked pitch, which trails the tape by about twice the step
// of a frame and is applied at frame closes only.
task automatic test_srv_ramp(bit full);
  rft_tb_rng pick = new(64'(seed) * 89 + 1);
  real top[SRV_HEADS] = full ? '{12.0, 12.0, 12.0, 12.0} : '{7.0, 3.5, 1.75, 1.75};
  real bottom[SRV_HEADS] = full ? '{1.25, 1.25, 1.25, 1.25} : '{5.0, 2.5, 1.25, 1.25};
  longint last = 0;
  longint limit;
  int seen_d[SRV_HEADS][4];
  real step[SRV_HEADS];
  srv_plan_heads(15, 12.0, 2, 20.0, pick);
  for (int h = 0; h < SRV_HEADS; h++) begin
    longint at = longint'(4.0 * 3.0 * SrvFrameUm / (top[h] * SrvSampleUs));
    srv[h].set_speed(top[h]);
    step[h] = 0.03;
    at = srv_ramp(h, at, top[h], bottom[h], step[h]);
    at = srv_ramp(h, at, bottom[h], top[h], step[h]);
    at += longint'(4.0 * SrvFrameUm / (srv[h].speed_value[$] * SrvSampleUs));
    srv[h].add_speed_knot(at, srv[h].speed_value[$]);
    if (at > last) last = at;
    foreach (seen_d[h][d]) seen_d[h][d] = 0;
  end
  // SRV_PITCH_INIT is the block's and a head takes it at its enable, whose
  // visit may lag the enable by the pipeline
  for (int h = 0; h < SRV_HEADS; h++) begin
    srv_write_pitch(h, top[h]);
    idle(64);
    srv_enable(h);
    idle(64);
  end
  limit = cycle + last + 400000;
  while (cycle < srv[0].base_cycle + last + 60000 && cycle < limit) begin
    for (int h = 0; h < SRV_HEADS; h++) begin
      logic [31:0] status;
      real pitch = srv_pitch_samples(srv[h].speed_at(cycle));
      int d;
      apb_read(srv_addr(h, R_SRV_STATUS), status);
      d = int'(status[3:2]);
      if (status[1:0] == SRV_ST_LOCK) begin
        real scaled = pitch / real'(1 << d);
        seen_d[h][d]++;
        check(
            scaled > 32.0 / (1.0 + 3.0 * step[h]) && scaled < 80.0 * (1.0 + 3.0 * step[h]),
            $sformatf(
            "ramp: head %0d uses D %0d at a pitch of %.1f samples in cycle %0d", h, d, pitch, cycle
            ));
      end
    end
    idle(int'(2.0 * SrvFrameUm / (12.0 * SrvSampleUs)));
  end
  srv_drain();
  srv_check_all(0.0, "ramp");
  srv_check_counts(0, 0, 0, "ramp");
  for (int d = 0; d < 4; d++) begin
    int reads = 0;
    for (int h = 0; h < SRV_HEADS; h++) reads += seen_d[h][d];
    check(reads > 0, $sformatf("ramp: no head in LOCK was read with D %0d", d));
  end
  srv_finish();
endtask

// Pitch register a quarter (heads 0 and 1) and four times (heads 2 and 3)
// the true pitch. SRV_PITCH_INIT is the block's, and a head takes it at its
// enable, so each pair is enabled after its value is written. The second
// write keeps 64 cycles from every enable, so that it falls in no head's
// enable visit, which may lag the enable by the pipeline. SEARCH needs eight
// intervals to learn the pitch, so the first record may come one whole
// frame later than with the right value.
task automatic test_srv_acquire(real speed);
  rft_tb_rng pick = new(64'(seed) * 83 + 11);
  srv_plan_heads(15, speed, 2, 20.0, pick);
  for (int h = 0; h < SRV_HEADS; h++) begin
    real pitch = srv_pitch_samples(speed) * ((h < 2) ? 0.25 : 4.0);
    if (h == 2) idle(64);
    if (h % 2 == 0) apb_write(srv_addr(3 - h, R_SRV_PITCH_INIT), int'(pitch + 0.5));
    if (h == 2) idle(64);
    srv_enable(h);
  end
  srv_wait_all(6, srv_limit(speed, 6));
  for (int h = 0; h < SRV_HEADS; h++) srv_check_lock(h, 2, "acquire");
  srv_drain();
  srv_check_all(SrvPesTol, "acquire");
  srv_check_counts(0, 0, 0, "acquire");
  srv_finish();
endtask

// tape frame that a head passes whole as its nth frame after the start
function automatic int srv_frame_ahead(int h, int nth);
  int first = srv[h].frame_of_x(srv[h].x_start);
  return srv[h].reverse ? first - 1 - nth : first + 1 + nth;
endfunction

// Head h loses burst h of one frame, and one stripe of burst h + 1 in a
// later one. Each such frame is bad with no valid sample and an erased
// LPOS bit, and the frames on both sides are good, except a frame after a
// split last burst (see srv_check_run).
task automatic test_srv_dropout(int reverse_mode);
  rft_tb_rng pick = new(64'(seed) * 79 + 5);
  srv_plan_heads(15, 12.0, reverse_mode, 20.0, pick);
  for (int h = 0; h < SRV_HEADS; h++) begin
    srv[h].drop_burst(srv_frame_ahead(h, 6), h);
    srv[h].drop_stripe(srv_frame_ahead(h, 11), (h + 1) % 4, 1 + h % 4);
  end
  for (int h = 0; h < SRV_HEADS; h++) srv_enable(h);
  srv_wait_all(16, srv_limit(12.0, 16));
  srv_drain();
  srv_check_all(SrvPesTol, "dropout");
  srv_check_counts(srv_bad_frames[0] + srv_bad_frames[1] + srv_bad_frames[2] + srv_bad_frames[3], 0,
                   0, "dropout");
  srv_finish();
endtask

// Frames without stripes until the head has lost lock, on one head at a
// time, nine frames apart. SRV_FRAME_CFG is the block's, so LOSS_COUNT is
// written before each head's empty frames, when the head before is past
// its own: 4, 1, 0 (taken as 1) and 2 for heads 0 to 3. Each head makes that
// many bad records, the last with LOCK low. The noise of the empty frames
// gives SEARCH short intervals, so, as with a wrong pitch register, the
// head may need one whole frame more to reacquire. The LOSS status bit
// raises irq through the summary.
task automatic test_srv_loss();
  rft_tb_rng pick = new(64'(seed) * 73 + 9);
  int head_loss[SRV_HEADS] = '{4, 1, 0, 2};
  int first_dropped[SRV_HEADS];
  longint resume[SRV_HEADS];
  int total_bad = 0;
  srv_plan_heads(15, 12.0, 2, 20.0, pick);
  for (int h = 0; h < SRV_HEADS; h++) begin
    apb_write(srv_addr(h, R_SRV_IRQ_ENABLE), 32'h1 << SRV_IRQ_LOSS);
    first_dropped[h] = srv_frame_ahead(h, 5 + 9 * h);
    for (int k = 0; k < 6; k++)
    for (int b = 0; b < 4; b++)
    srv[h].drop_burst(srv[h].reverse ? first_dropped[h] - k : first_dropped[h] + k, b);
  end
  for (int h = 0; h < SRV_HEADS; h++) srv_enable(h);
  for (int h = 0; h < SRV_HEADS; h++) begin
    logic [31:0] cfg = 32'(SRV_LPOS_THR_RESET) << F_SRV_LPOS_THR_LSB;
    cfg[F_SRV_LOSS_COUNT_LSB+:4] = 4'(head_loss[h]);
    // the head before is past its empty frames, and this one not yet at them
    if (h > 0) begin
      srv_wait_frames(h - 1, 5 + 9 * h - 1, srv_limit(12.0, 5 + 9 * h));
      srv_wait_frames(h, 5 + 9 * h - 1, srv_limit(12.0, 5 + 9 * h));
      check(srv[h].frames_done < 5 + 9 * h + 1, $sformatf(
            "loss: head %0d reached its empty frames before LOSS_COUNT was written", h));
    end
    apb_write(srv_addr((h + 1) % SRV_HEADS, R_SRV_FRAME_CFG), cfg);
  end
  srv_wait_all(5 + 9 * 3 + 12, srv_limit(12.0, 5 + 9 * 3 + 12));
  srv_drain();
  for (int h = 0; h < SRV_HEADS; h++) begin
    int lost = (head_loss[h] == 0) ? 1 : head_loss[h];
    int ends = -1;
    int bad = 0;
    resume[h] = 0;
    foreach (srv[h].frame_index[i]) begin
      if (srv[h].frame_index[i] == first_dropped[h] + (srv[h].reverse ? -5 : 5))
        resume[h] = longint'(srv[h].frame_last[i]);
    end
    // the record with LOCK low and the first after it
    foreach (srv_head_data[h][k]) begin
      if (k < srv_run_start[h]) continue;
      if (srv_head_data[h][k][SRV_REC_BAD]) bad++;
      if (!srv_head_data[h][k][SRV_REC_LOCK] && ends < 0) ends = k;
    end
    total_bad += lost;
    check(bad == lost, $sformatf("loss: head %0d made %0d bad records, expected %0d", h, bad, lost
          ));
    check(ends >= 0, $sformatf("loss: head %0d sent no record with LOCK low", h));
    if (ends < 0) continue;
    check(srv_check_run(h, srv_run_start[h], ends + 1, SrvPesTol, "loss") == 0, $sformatf(
          "loss: head %0d missed frames before the loss", h));
    srv_check_lock_from(h, resume[h], ends + 1, 2, 1'b0, "reacquire");
    check(srv_check_run(h, ends + 1, srv_head_data[h].size(), SrvPesTol, "reacquire") == 0,
          $sformatf("reacquire: head %0d missed frames", h));
    apb_read_check(srv_addr(h, R_SRV_IRQ_STATUS), 32'h1 << SRV_IRQ_LOSS, 32'h1 << SRV_IRQ_LOSS);
  end
  srv_check_counts(total_bad, SRV_HEADS, 0, "loss");
  check(irq, "loss: irq low with enabled LOSS status bits set");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h1 << SUMMARY_SERVO);
  for (int h = 0; h < SRV_HEADS; h++) apb_write(srv_addr(h, R_SRV_IRQ_STATUS), 32'hF);
  idle(4);
  check(!irq, "loss: irq high after every servo status bit was cleared");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h0);
  srv_finish();
endtask

// Head 1 is disabled in mid-traffic shortly after one of its frames
// closed, and enabled again five frames later. Its records stop within a
// few cycles of S + 2, the new run starts at FRAME 0 with its lock, and the
// other heads miss nothing.
task automatic test_srv_disable();
  rft_tb_rng pick = new(64'(seed) * 71 + 13);
  int        h = 1;
  int        kept;
  longint    close;
  srv_plan_heads(15, 12.0, 2, 20.0, pick);
  for (int g = 0; g < SRV_HEADS; g++) srv_enable(g);
  srv_wait_frames(h, 8, srv_limit(12.0, 8));
  // the frame closes about two pitches after its last stripe
  close = longint'(srv[h].frame_last[$]) + longint'(8.0 * srv_pitch_samples(12.0));
  while (cycle < close) @(posedge clk);
  srv_disable(h);
  kept = srv_head_data[h].size();
  idle(200);
  foreach (srv_head_data[h][k]) begin
    if (k >= kept || srv_head_cycle[h][k] > srv_disable_cycle[h])
      check(srv_head_cycle[h][k] <= srv_disable_cycle[h] + 8, $sformatf(
            "disable: head %0d record in cycle %0d, disabled from cycle %0d",
            h,
            srv_head_cycle[h][k],
            srv_disable_cycle[h]
            ));
  end
  apb_read_check(srv_addr(h, R_SRV_STATUS), SRV_ST_OFF, 32'h3);
  check(srv_check_run(h, 0, srv_head_data[h].size(), SrvPesTol, "before disable") == 0,
        "disable: head 1 missed frames before it was disabled");
  srv_wait_frames(h, srv[h].frames_done + 5, srv_limit(12.0, 5));
  srv_enable(h);
  srv_wait_frames(h, srv[h].frames_done + 8, srv_limit(12.0, 8));
  srv_drain();
  srv_check_lock(h, 1, "enable again");
  srv_check_all(SrvPesTol, "disable");
  srv_check_counts(0, 0, 0, "disable");
  srv_finish();
endtask

// Head 0 gets the same pattern three times, with the other heads carrying
// patterns, noise and nothing, and a stall of four frames at 12 m/s in the
// same place of every run. With noise the other heads run, in reverse and
// with their own PES_K, PES_R0 and interrupt enables. Head 0's records must
// be identical, and the stall must have cost it records, which its FRAME
// steps and its OVERFLOW status bit show. The block's OVERFLOW counter holds
// the drops of every head.
task automatic test_srv_isolation();
  logic  [63:0] reference       [$];
  int           reference_drops;
  string        names           [3] = '{"patterns", "noise", "nothing"};
  for (int run = 0; run < 3; run++) begin
    rft_tb_rng pick = new(64'(seed) * 67 + 21);
    rft_tb_rng values = new(64'(seed) * 13 + 7);
    longint stall;
    int drops;
    int block_drops = 0;
    int count;
    if (run > 0) begin
      apply_reset(6);
      for (int h = 0; h < SRV_HEADS; h++) begin
        srv[h].close_truth();
        srv[h] = new(h, 64'(seed) * 7_777_777 + 64'(h) * 1013 + 5);
        srv_kind[h] = SrvIdle;
        srv_reverse[h] = 1'b0;
        srv_head_data[h].delete();
        srv_head_cycle[h].delete();
      end
    end
    srv_truth_on = run == 0;
    // the Head registers of the noise run go in before head 0's source
    // starts, so that head 0's enable keeps its place in the pattern
    for (int h = 1; h < SRV_HEADS && run == 1; h++) begin
      srv_reverse[h] = 1'b1;
      apb_write(srv_addr(h, R_SRV_PES_K), values.below(32'h1_0000));
      apb_write(srv_addr(h, R_SRV_PES_R0), values.below(32'h1_0000));
      apb_write(srv_addr(h, R_SRV_IRQ_ENABLE), 32'hF);
    end
    srv_plan_heads(1, 12.0, 0, 20.0, pick);
    for (int h = 1; h < SRV_HEADS; h++) begin
      if (run == 0) srv_plan_heads(1 << h, 12.0, 2, 20.0, pick);
      if (run == 1) srv_start_noise(h);
    end
    for (int h = 0; h < SRV_HEADS; h++) if (run < 2 || h == 0) srv_enable(h);
    stall = srv[0].base_cycle + longint'(6.5 * 4.0 * SrvFrameUm / (12.0 * SrvSampleUs));
    srv_stall_from.push_back(stall);
    srv_stall_to.push_back(stall + longint'(4.0 * 4.0 * SrvFrameUm / (12.0 * SrvSampleUs)));
    srv_wait_frames(0, 16, srv_limit(12.0, 16));
    srv_drain();
    drops = srv_frame_gaps(0, 0);
    apb_read_check(srv_addr(0, R_SRV_IRQ_STATUS), 32'(drops > 0) << SRV_IRQ_OVERFLOW,
                   32'h1 << SRV_IRQ_OVERFLOW);
    for (int h = 0; h < SRV_HEADS; h++) block_drops += srv_frame_gaps(h, 0);
    srv_count(run + 1, SRV_EVT_OVERFLOW, count);
    check(count == block_drops, $sformatf(
          "isolation: OVERFLOW count %0d with %s, the heads' FRAME steps miss %0d records",
          count,
          names[run],
          block_drops
          ));
    if (run == 0) begin
      reference = srv_head_data[0];
      reference_drops = drops;
      check(drops > 0, "isolation: the stall dropped no record of head 0");
    end else begin
      check(srv_head_data[0] == reference, $sformatf(
            "isolation: head 0 sent %0d records with the other heads carrying %s, %0d with patterns",
            srv_head_data[0].size(),
            names[run],
            reference.size()
            ));
      for (int k = 0; k < reference.size() && k < srv_head_data[0].size(); k++) begin
        if (srv_head_data[0][k] == reference[k]) continue;
        fail($sformatf(
             "isolation: head 0 record %0d is %016h with %s, %016h with patterns",
             k,
             srv_head_data[0][k],
             names[run],
             reference[k]
             ));
        break;
      end
      check(drops == reference_drops, $sformatf(
            "isolation: head 0 dropped %0d records with %s, %0d with patterns",
            drops,
            names[run],
            reference_drops
            ));
    end
  end
  srv_finish();
endtask

// tape frame of sync bit position (0 first) of the nth word that a head
// meets from its third whole frame on
function automatic int srv_sync_frame(int h, int nth, int position);
  return srv_frame_ahead(h, 3 + 36 * nth + (srv[h].reverse ? 35 - position : position));
endfunction

// LPOS words in one direction at 12 m/s. Each head's WORD status bit is
// polled every 1,200 cycles, and each word it flags is read and the bit
// cleared. Each head's words must be those that the specification's framer
// finds in the written bits, in order. With dropouts, head 3 loses a stripe
// in a data frame of its second word, which must come flagged, head 2 loses
// one sync frame of its second word, whose sync bit is 0, and still finds
// the word, and head 1 loses two and does not. The words seen go to
// servo_words.txt for the accuracy script.
task automatic test_srv_lpos(int reverse_mode, int words_wanted, real snr, bit dropouts);
  rft_tb_rng pick = new(64'(seed) * 61 + 17);
  int frames = words_wanted * 36 + 6;
  int all_words = 0;
  int all_erased = 0;
  int count;
  int fd;
  srv_plan_heads(15, 12.0, reverse_mode, snr, pick);
  for (int h = 0; h < SRV_HEADS; h++) begin
    int first = srv_frame_ahead(h, 3);
    srv[h].word_origin = srv[h].reverse ? first - 35 : first;
    srv[h].lpos_cache.delete();
  end
  if (dropouts && words_wanted >= 2) begin
    srv[3].drop_stripe(srv_frame_ahead(3, 3 + 36 + 20), 1, 3);
    srv[2].drop_stripe(srv_sync_frame(2, 1, 3), 1, 3);
    srv[1].drop_stripe(srv_sync_frame(1, 1, 3), 1, 3);
    srv[1].drop_stripe(srv_sync_frame(1, 1, 5), 1, 3);
  end
  for (int h = 0; h < SRV_HEADS; h++) srv_enable(h);
  while (srv[0].frames_done < frames && cycle < srv_limit(
      12.0, frames
  )) begin
    for (int h = 0; h < SRV_HEADS; h++) begin
      logic [31:0] status;
      logic [31:0] word;
      apb_read(srv_addr(h, R_SRV_IRQ_STATUS), status);
      if (!status[SRV_IRQ_WORD]) continue;
      apb_write(srv_addr(h, R_SRV_IRQ_STATUS), 32'h1 << SRV_IRQ_WORD);
      apb_read(srv_addr(h, R_SRV_LPOS_WORD), word);
      check(word[29], $sformatf("lpos: head %0d WORD status set, SRV_LPOS_WORD %08h", h, word));
      srv_lpos_seen[h].push_back(int'(word[28:0]));
      srv_lpos_cycle[h].push_back(apb.setup_cycle);
    end
    idle(1200);
  end
  srv_drain();
  for (int h = 0; h < SRV_HEADS; h++) begin
    logic [27:0] words[$];
    logic [27:0] known[$];
    bit erased[$];
    int missing = (dropouts && words_wanted >= 2 && h == 1) ? 2 : 1;
    srv_words_of_truth(h, srv_run_start[h], srv_head_data[h].size(), words, erased, known, 1'b0);
    check(words.size() >= words_wanted - missing, $sformatf(
          "lpos: head %0d, only %0d words in the written bits", h, words.size()));
    srv_words_of_truth(h, srv_run_start[h], srv_head_data[h].size(), words, erased, known);
    check(srv_lpos_seen[h].size() == words.size(), $sformatf(
          "lpos: head %0d showed %0d words, the written bits hold %0d",
          h,
          srv_lpos_seen[h].size(),
          words.size()
          ));
    foreach (words[j]) begin
      int expected = int'({erased[j], words[j]});
      int mask = int'({1'b1, known[j]});
      all_erased += erased[j];
      if (j < srv_lpos_seen[h].size())
        check(((srv_lpos_seen[h][j] ^ expected) & mask) == 0, $sformatf(
              "lpos: head %0d word %0d reads %08h, written %08h with known bits %08h",
              h,
              j,
              srv_lpos_seen[h][j],
              expected,
              mask
              ));
      srv_expect($sformatf("word %0d %07h %0d", h, words[j], erased[j]));
    end
    all_words += words.size();
  end
  srv_count(0, SRV_EVT_WORD, count);
  check(count == all_words, $sformatf(
        "lpos: WORDS count %0d, the heads' words %0d", count, all_words));
  srv_count(3, SRV_EVT_ERASED, count);
  check(count == all_erased, $sformatf("lpos: ERASED count %0d, expected %0d", count, all_erased));
  if (srv_dump) begin
    fd = $fopen({case_dir, "/servo_words.txt"}, "w");
    $fdisplay(fd, "# head cycle value of every SRV_LPOS_WORD read after a WORD status bit");
    for (int h = 0; h < SRV_HEADS; h++) begin
      foreach (srv_lpos_seen[h][j])
      $fdisplay(fd, "%0d %0d %08h", h, srv_lpos_cycle[h][j], srv_lpos_seen[h][j]);
    end
    $fclose(fd);
  end
  srv_check_all(SrvPesTol, "lpos");
  srv_finish();
endtask

// Four heads at 12 m/s with TREADY low 20% of the cycles: no record lost
task automatic test_srv_backpressure();
  rft_tb_rng pick = new(64'(seed) * 59 + 23);
  srv_plan_heads(15, 12.0, 2, 20.0, pick);
  for (int h = 0; h < SRV_HEADS; h++) srv_enable(h);
  srv_ready_low_permille = 200;
  srv_wait_all(30, srv_limit(12.0, 30));
  srv_drain();
  srv_check_all(SrvPesTol, "backpressure");
  srv_check_counts(0, 0, 0, "backpressure");
  srv_finish();
endtask

// Four heads on the same frame positions at 12 m/s, and TREADY low from
// half a frame after a close for five frames. Each head makes five records
// in the stall, keeps two and drops three, with the OVERFLOW event, and
// the kept records leave in round-robin order.
task automatic test_srv_overflow();
  rft_tb_rng pick = new(64'(seed) * 53 + 29);
  real frame_cycles = 4.0 * SrvFrameUm / (12.0 * SrvSampleUs);
  longint stall;
  int first_after;
  srv_plan_heads(15, 12.0, 0, 20.0, pick);
  for (int h = 1; h < SRV_HEADS; h++) srv[h].x_start = srv[0].x_start;
  for (int h = 0; h < SRV_HEADS; h++) begin
    apb_write(srv_addr(h, R_SRV_IRQ_ENABLE), 32'h1 << SRV_IRQ_OVERFLOW);
    srv_enable(h);
  end
  srv_wait_all(6, srv_limit(12.0, 6));
  stall = longint'(srv[0].frame_last[$] + 0.5 * frame_cycles);
  srv_stall_from.push_back(stall);
  srv_stall_to.push_back(stall + longint'(5.0 * frame_cycles));
  while (cycle < stall) @(posedge clk);
  first_after = srv_rec_data.size();
  srv_wait_all(16, srv_limit(12.0, 12));
  srv_drain();
  for (int h = 0; h < SRV_HEADS; h++) begin
    check(srv_check_run(h, srv_run_start[h], srv_head_data[h].size(), SrvPesTol, "overflow") == 3,
          $sformatf("overflow: head %0d does not miss exactly three frames", h));
    apb_read_check(srv_addr(h, R_SRV_IRQ_STATUS), 32'h1 << SRV_IRQ_OVERFLOW,
                   32'h1 << SRV_IRQ_OVERFLOW);
    srv_expect($sformatf("drop %0d 3", h));
  end
  srv_check_counts(0, 0, 3 * SRV_HEADS, "overflow");
  for (int k = first_after + 1; k < first_after + 8 && k < srv_rec_data.size(); k++)
    check(srv_field(srv_rec_data[k], 0, 2) == (srv_field(srv_rec_data[k-1], 0, 2) + 1) % 4,
          $sformatf(
          "overflow: record %0d after the stall is of head %0d, after head %0d",
          k,
          srv_field(
              srv_rec_data[k], 0, 2
          ),
          srv_field(
              srv_rec_data[k-1], 0, 2
          )
          ));
  check(irq, "overflow: irq low with enabled OVERFLOW status bits set");
  srv_finish();
endtask

// Block reset in mid-traffic with a record waiting and an APB read in
// flight, then an APB write to a Block register (SRV_SYNC, through head 2's
// address) in the first cycle out of reset, read back through every head.
// Every head is disabled with its registers at reset, no record comes, and
// the heads lock again once enabled.
task automatic test_srv_reset_block();
  rft_tb_rng pick = new(64'(seed) * 47 + 31);
  srv_plan_heads(15, 12.0, 2, 20.0, pick);
  for (int h = 0; h < SRV_HEADS; h++) srv_enable(h);
  srv_wait_all(5, srv_limit(12.0, 5));
  srv_stall_from.push_back(cycle);
  srv_stall_to.push_back(cycle + 1000000);
  while (!m_servo_tvalid && cycle < srv_limit(12.0, 2)) @(posedge clk);
  check(m_servo_tvalid, "reset: no record waits before the reset");

  #(DriveDelay);
  apb_bus.psel = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite = 1'b0;
  apb_bus.paddr = srv_addr(2, R_SRV_LAST_LO);
  @(posedge clk);
  #(DriveDelay);
  apb_bus.penable = 1'b1;
  #(ClockPeriod * 0.2);
  assert_reset();
  repeat (5) @(posedge clk);
  #(DriveDelay);
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  #(ClockPeriod * 0.1);
  srv_stall_from.delete();
  srv_stall_to.delete();
  release_reset();
  for (int h = 0; h < SRV_HEADS; h++) srv_count_base[h] = srv_head_data[h].size();

  // first cycle out of reset
  apb_write(srv_addr(2, R_SRV_SYNC), 32'h5A);
  check(apb.setup_cycle == reset_release, $sformatf(
        "reset: the first access started in cycle %0d, the first cycle out of reset is %0d",
        apb.setup_cycle,
        reset_release
        ));
  for (int h = 0; h < SRV_HEADS; h++) apb_read_check(srv_addr(h, R_SRV_SYNC), 32'h5A);
  apb_write(srv_addr(0, R_SRV_SYNC), 32'(SRV_SYNC_RESET));
  apb_read_check(srv_addr(0, R_SRV_CTRL), 32'h0);
  for (int h = 0; h < SRV_HEADS; h++) begin
    apb_read_check(srv_addr(h, R_SRV_STATUS), 32'h0);
    apb_read_check(srv_addr(h, R_SRV_LAST_LO), 32'h0);
    apb_read_check(srv_addr(h, R_SRV_LAST_HI), 32'h0);
    apb_read_check(srv_addr(h, R_SRV_COUNT_BASE), 32'h0);
    apb_read_check(srv_addr(h, R_SRV_PITCH_INIT), SRV_PITCH_INIT_RESET);
    apb_read_check(srv_addr(h, R_SRV_SYNC), SRV_SYNC_RESET);
  end
  begin
    int sent = srv_rec_data.size();
    idle(int'(2.0 * 4.0 * SrvFrameUm / (12.0 * SrvSampleUs)));
    check(srv_rec_data.size() == sent, "reset: records after the reset with every head disabled");
  end
  for (int h = 0; h < SRV_HEADS; h++) begin
    srv_write_pitch(h, 12.0);
    srv_enable(h);
  end
  srv_wait_all(srv[0].frames_done + 8, srv_limit(12.0, 8));
  srv_drain();
  for (int h = 0; h < SRV_HEADS; h++) srv_check_lock(h, 1, "after reset");
  srv_check_counts(0, 0, 0, "after reset");
  srv_check_all(SrvPesTol, "after reset");
  srv_finish();
endtask

// Head 2's ENABLE reset in mid-traffic, with an APB read of the head in the
// first cycle the port is free after the write. The head reads disabled,
// keeps its LPOS word and status bits and sends nothing, while the block's
// counters and last record follow the other heads, and the other heads
// miss nothing. Enabled again, it restarts from SEARCH with FRAME 0 and no
// LPOS word.
task automatic test_srv_reset_enable();
  rft_tb_rng        pick = new(64'(seed) * 43 + 37);
  int               h = 2;
  int               kept;
  longint           first;
  logic      [63:0] last;
  logic      [31:0] word_before;
  logic      [31:0] status_before;
  logic      [31:0] frames_before;
  logic      [31:0] frames_after;
  logic      [31:0] rdata;
  srv_plan_heads(15, 12.0, 2, 20.0, pick);
  for (int g = 0; g < SRV_HEADS; g++) srv_enable(g);
  srv_wait_frames(h, 7, srv_limit(12.0, 7));
  idle(int'(0.6 * 4.0 * SrvFrameUm / (12.0 * SrvSampleUs)));

  // the write and a read back to back
  #(DriveDelay);
  apb_bus.psel = 1'b1;
  apb_bus.penable = 1'b0;
  apb_bus.pwrite = 1'b1;
  apb_bus.paddr = srv_addr(h, R_SRV_CTRL);
  apb_bus.pwdata = srv_reverse[h] << F_SRV_REVERSE;
  srv_disable_cycle[h] = cycle + 2;
  if (apb.fd_regs != 0)
    $fdisplay(apb.fd_regs, "%0d %05h %08h", cycle + 2, apb_bus.paddr, apb_bus.pwdata);
  @(posedge clk);
  #(DriveDelay);
  apb_bus.penable = 1'b1;
  do @(posedge clk); while (!pready);
  check(!pslverr, "reset enable: SRV_CTRL write refused");
  #(DriveDelay);
  apb_bus.penable = 1'b0;
  apb_bus.pwrite  = 1'b0;
  apb_bus.paddr   = srv_addr(h, R_SRV_STATUS);
  @(posedge clk);
  #(DriveDelay);
  apb_bus.penable = 1'b1;
  do @(posedge clk); while (!pready);
  rdata = prdata;
  check(!pslverr && rdata[1:0] == SRV_ST_OFF, $sformatf(
        "reset enable: SRV_STATUS %08h in the first read after the write", rdata));
  #(DriveDelay);
  apb_bus.psel = 1'b0;
  apb_bus.penable = 1'b0;
  @(posedge clk);

  apb_read(srv_addr(h, R_SRV_LPOS_WORD), word_before);
  apb_read(srv_addr(h, R_SRV_IRQ_STATUS), status_before);
  apb_read(srv_addr(h, R_SRV_COUNT_BASE), frames_before);
  first = apb.setup_cycle;
  kept  = srv_head_data[h].size();
  idle(int'(2.0 * 4.0 * SrvFrameUm / (12.0 * SrvSampleUs)));
  apb_read(srv_addr(h + 1, R_SRV_COUNT_BASE), frames_after);
  check(frames_after == frames_before + srv_taken_between(first + 2, apb.setup_cycle + 1),
        $sformatf(
        "reset enable: FRAMES count %0d, then %0d, with %0d records taken in between",
        frames_before,
        frames_after,
        srv_taken_between(
            first + 2, apb.setup_cycle + 1
        )
        ));
  check(srv_head_data[h].size() == kept, "reset enable: records of the disabled head");
  apb_read_check(srv_addr(h, R_SRV_LPOS_WORD), word_before);
  apb_read_check(srv_addr(h, R_SRV_IRQ_STATUS), status_before);
  apb_read(srv_addr(h, R_SRV_LAST_LO), rdata);
  last = srv_last_taken(-1, apb.setup_cycle + 1);
  check(rdata == last[31:0] && last[1:0] != 2'(h), $sformatf(
        "reset enable: SRV_LAST_LO %08h, last record taken %016h", rdata, last));
  apb_read_check(srv_addr(h - 1, R_SRV_LAST_HI), last[63:32]);
  srv_enable(h);
  apb_read_check(srv_addr(h, R_SRV_LPOS_WORD), 32'h0, 32'h1 << 29);
  srv_wait_frames(h, srv[h].frames_done + 8, srv_limit(12.0, 8));
  srv_drain();
  srv_check_lock(h, 1, "enable after reset");
  srv_check_all(SrvPesTol, "reset enable");
  srv_check_counts(0, 0, 0, "reset enable");
  srv_finish();
endtask

// servo_frame moves one cycle later in mid-traffic, as when the readers'
// converter slips a sample. The head order follows the marker, every
// enabled head restarts as on an enable, and each locks again with FRAME 0.
task automatic test_srv_realign();
  rft_tb_rng pick = new(64'(seed) * 37 + 41);
  int        kept                            [SRV_HEADS];
  longint    moved;
  srv_plan_heads(15, 12.0, 2, 20.0, pick);
  for (int h = 0; h < SRV_HEADS; h++) srv_enable(h);
  srv_wait_all(8, srv_limit(12.0, 8));
  idle(int'(0.3 * 4.0 * SrvFrameUm / (12.0 * SrvSampleUs)));
  for (int h = 0; h < SRV_HEADS; h++) kept[h] = srv_head_data[h].size();
  moved = cycle + 2;
  srv_phase = srv_phase + 1;
  srv_wait_all(srv[0].frames_done + 8, srv_limit(12.0, 8));
  srv_drain();
  for (int h = 0; h < SRV_HEADS; h++) begin
    // a record of a frame that closed as the marker moved may still come
    while (kept[h] < srv_head_data[h].size() && srv_head_cycle[h][kept[h]] < moved + 64) kept[h]++;
    check(srv_check_run(h, 0, kept[h], SrvPesTol, "before the move") == 0, $sformatf(
          "realign: head %0d missed frames before the move", h));
    srv_check_lock_from(h, moved, kept[h], 1, 1'b1, "realign");
    check(srv_check_run(h, kept[h], srv_head_data[h].size(), SrvPesTol, "after the move") == 0,
          $sformatf("realign: head %0d missed frames after the move", h));
  end
  srv_check_counts(0, 0, 0, "realign");
  srv_finish();
endtask

function automatic bit srv_block_scope(logic [11:0] offset);
  return offset == R_SRV_PITCH_INIT || offset == R_SRV_DETECT || offset == R_SRV_AMP_INIT
      || offset == R_SRV_FRAME_CFG || offset == R_SRV_SYNC || offset == R_SRV_LAST_LO
      || offset == R_SRV_LAST_HI || offset >= R_SRV_COUNT_BASE;
endfunction

// Servo registers through every head's address: reset values, stored bits
// with the Block and Head scopes, read-only registers, refused offsets, then
// a short run for the W1C and RC rules
task automatic test_srv_regs();
  register_row_t rows[9] = '{
      '{R_SRV_CTRL, 32'h0, 32'h3},
      '{R_SRV_PITCH_INIT, 32'h68, 32'h1FFF},
      '{R_SRV_DETECT, 32'h0003_0AC6, 32'h00FF_FFFF},
      '{R_SRV_AMP_INIT, 32'h200, 32'hFFF},
      '{R_SRV_FRAME_CFG, 32'hC04, 32'h3F0F},
      '{R_SRV_PES_K, 32'hE245, 32'hFFFF},
      '{R_SRV_PES_R0, 32'h8000, 32'hFFFF},
      '{R_SRV_SYNC, 32'hE8, 32'hFF},
      '{R_SRV_IRQ_ENABLE, 32'h0, 32'hF}
  };
  logic [11:0] read_only[6] = '{
      R_SRV_STATUS,
      R_SRV_PITCH,
      R_SRV_LAST_LO,
      R_SRV_LAST_HI,
      R_SRV_LPOS_WORD,
      R_SRV_IRQ_STATUS
  };
  logic [11:0] refused[8] = '{
      12'h002,
      12'h03C,
      12'h058,
      12'h05C,
      12'h060,
      12'h100,
      12'h800,
      12'hFFC
  };
  rft_tb_rng pick = new(64'(seed) * 41 + 43);
  int count;

  // reset values
  apb_read_check(global_addr(R_GLB_CONFIG), 32'h1 << F_CONFIG_SERVO, 32'h1 << F_CONFIG_SERVO);
  for (int h = 0; h < SRV_HEADS; h++) begin
    foreach (rows[i]) apb_read_check(srv_addr(h, rows[i].offset), rows[i].reset);
    foreach (read_only[i]) apb_read_check(srv_addr(h, read_only[i]), 32'h0);
    for (int e = 0; e < SRV_NUM_COUNTS; e++)
    apb_read_check(srv_addr(h, R_SRV_COUNT_BASE + 12'(4 * e)), 32'h0);
  end

  // stored bits. A Block register written through one head's address
  // reads the same through every head's, and a Head register holds a value
  // of its own per head, which a write through one head leaves alone on
  // the others.
  foreach (rows[i]) begin
    logic [31:0] values[SRV_HEADS];
    if (rows[i].offset == R_SRV_CTRL) continue;
    if (srv_block_scope(rows[i].offset)) begin
      values[0] = 32'(pick.next64());
      apb_write(srv_addr(i % SRV_HEADS, rows[i].offset), values[0]);
      for (int h = 0; h < SRV_HEADS; h++) begin
        apb_read_check(srv_addr(h, rows[i].offset), values[0] & rows[i].mask);
      end
      apb_write(srv_addr((i + 1) % SRV_HEADS, rows[i].offset), rows[i].reset);
      for (int h = 0; h < SRV_HEADS; h++) begin
        apb_read_check(srv_addr(h, rows[i].offset), rows[i].reset);
      end
      continue;
    end
    apb_write(srv_addr(i % SRV_HEADS, rows[i].offset), ~rows[i].reset);
    for (int h = 0; h < SRV_HEADS; h++) begin
      apb_read_check(srv_addr(h, rows[i].offset),
                     (h == i % SRV_HEADS) ? ~rows[i].reset & rows[i].mask : rows[i].reset);
    end
    for (int h = 0; h < SRV_HEADS; h++) begin
      values[h] = 32'(pick.next64());
      apb_write(srv_addr(h, rows[i].offset), values[h]);
    end
    for (int h = 0; h < SRV_HEADS; h++) begin
      apb_read_check(srv_addr(h, rows[i].offset), values[h] & rows[i].mask);
    end
    for (int h = 0; h < SRV_HEADS; h++) apb_write(srv_addr(h, rows[i].offset), rows[i].reset);
  end
  apb_write(srv_addr(3, R_SRV_CTRL), 32'hFFFF_FFFE);
  apb_read_check(srv_addr(3, R_SRV_CTRL), 32'h2);
  apb_read_check(srv_addr(3, R_SRV_STATUS), 32'h0);
  apb_write(srv_addr(3, R_SRV_CTRL), 32'h0);

  // read-only registers ignore writes, and refused offsets change nothing
  for (int h = 0; h < SRV_HEADS; h++) begin
    foreach (read_only[i]) begin
      if (read_only[i] == R_SRV_IRQ_STATUS) continue;
      apb_write(srv_addr(h, read_only[i]), 32'hFFFF_FFFF);
      apb_read_check(srv_addr(h, read_only[i]), 32'h0);
    end
    foreach (refused[i]) begin
      apb_read_refused(srv_addr(h, refused[i]));
      apb_write_refused(srv_addr(h, refused[i]), 32'hFFFF_FFFF);
    end
  end
  apb_write_refused(srv_addr(1, R_SRV_PITCH_INIT) | 18'h1, 32'h1FFF);
  for (int h = 0; h < SRV_HEADS; h++)
    foreach (rows[i]) apb_read_check(srv_addr(h, rows[i].offset), rows[i].reset);
  apb_read_refused({4'd10, 2'd0, R_SRV_CTRL});

  // events on head 2: records and one bad frame at 12 m/s
  srv_plan_heads(1 << 2, 12.0, 0, 20.0, pick);
  srv[2].drop_burst(srv_frame_ahead(2, 5), 2);
  apb_write(srv_addr(2, R_SRV_IRQ_ENABLE), 32'h1 << SRV_IRQ_BAD);
  srv_enable(2);
  srv_wait_frames(2, 8, srv_limit(12.0, 8));
  srv_drain();
  check(irq, "regs: irq low with the BAD_FRAME status bit enabled and set");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h1 << SUMMARY_SERVO);
  apb_read_check(srv_addr(2, R_SRV_IRQ_STATUS), 32'h1 << SRV_IRQ_BAD);
  apb_read_check(srv_addr(1, R_SRV_IRQ_STATUS), 32'h0);
  srv_count(0, SRV_EVT_BAD, count);
  check(count == 1, $sformatf("regs: BAD count %0d after one bad frame", count));
  srv_count(1, SRV_EVT_FRAME, count);
  check(count == srv_head_data[2].size() && count > 0, $sformatf(
        "regs: FRAMES count %0d, %0d records", count, srv_head_data[2].size()));
  apb_read_check(srv_addr(3, R_SRV_LAST_LO), srv_head_data[2][$][31:0]);
  apb_read_check(srv_addr(2, R_SRV_LAST_HI), srv_head_data[2][$][63:32]);
  apb_read_check(srv_addr(2, R_SRV_STATUS), SRV_ST_LOCK, 32'h3);
  check(srv_check_run(2, 0, srv_head_data[2].size(), SrvPesTol, "regs") == 0,
        "regs: frames missed");
  srv_disable(2);
  srv_kind[2] = SrvIdle;

  // W1C: a zero leaves the bit, a one clears it; RC: any write clears
  apb_write(srv_addr(2, R_SRV_IRQ_STATUS), 32'h0);
  apb_read_check(srv_addr(2, R_SRV_IRQ_STATUS), 32'h1 << SRV_IRQ_BAD);
  apb_write(srv_addr(2, R_SRV_IRQ_STATUS), 32'h1 << SRV_IRQ_BAD);
  apb_read_check(srv_addr(2, R_SRV_IRQ_STATUS), 32'h0);
  idle(4);
  check(!irq, "regs: irq high after the status bit was cleared");
  apb_read_check(global_addr(R_GLB_IRQ_SUMMARY), 32'h0);
  apb_write(srv_addr(0, R_SRV_COUNT_BASE + 12'(4 * SRV_EVT_BAD)), 32'h0);
  for (int h = 0; h < SRV_HEADS; h++)
    apb_read_check(srv_addr(h, R_SRV_COUNT_BASE + 12'(4 * SRV_EVT_BAD)), 32'h0);
  apb_write(srv_addr(3, R_SRV_COUNT_BASE + 12'(4 * SRV_EVT_FRAME)), 32'hFFFF_FFFF);
  for (int h = 0; h < SRV_HEADS; h++)
    apb_read_check(srv_addr(h, R_SRV_COUNT_BASE + 12'(4 * SRV_EVT_FRAME)), 32'h0);
  apb_read_check(srv_addr(2, R_SRV_STATUS), SRV_ST_OFF, 32'h3);
  apb_read_check(srv_addr(2, R_SRV_LAST_LO), srv_head_data[2][$][31:0]);
  srv_finish();
endtask

// Register scope in mid-traffic. Four heads run at 12 m/s in LOCK. SRV_FRAME_CFG
// written through head 2's address with LPOS_THR at its largest, 63/64 of
// the pitch, erases the LPOS bit of every head's frames from the write on,
// and reads the same through every head's address. SRV_PES_K written as 0
// through head 1's address zeroes head 1's position samples only and reads
// back on head 1 only.
task automatic test_srv_scope();
  rft_tb_rng pick = new(64'(seed) * 29 + 47);
  logic [31:0] cfg = (32'(SRV_LOSS_COUNT_RESET) << F_SRV_LOSS_COUNT_LSB) |
      (32'h3F << F_SRV_LPOS_THR_LSB);
  int first[SRV_HEADS];
  longint written;
  srv_plan_heads(15, 12.0, 2, 20.0, pick);
  for (int h = 0; h < SRV_HEADS; h++) srv_enable(h);
  srv_wait_all(6, srv_limit(12.0, 6));
  for (int h = 0; h < SRV_HEADS; h++) begin
    apb_read_check(srv_addr(h, R_SRV_STATUS), SRV_ST_LOCK, 32'h3);
    srv_wait_frames(h, 6, srv_limit(12.0, 6));
  end
  apb_write(srv_addr(2, R_SRV_FRAME_CFG), cfg);
  written = write_effect_cycle();
  apb_write(srv_addr(1, R_SRV_PES_K), 32'h0);
  for (int h = 0; h < SRV_HEADS; h++) begin
    apb_read_check(srv_addr(h, R_SRV_FRAME_CFG), cfg);
    apb_read_check(srv_addr(h, R_SRV_PES_K), (h == 1) ? 32'h0 : 32'(SRV_PES_K_RESET));
  end
  // a record taken this late closed its frame after both writes
  for (int h = 0; h < SRV_HEADS; h++) first[h] = srv_head_data[h].size();
  for (int h = 0; h < SRV_HEADS; h++)
    srv_wait_frames(h, srv[h].frames_done + 5, srv_limit(12.0, 5));
  srv_drain();
  for (int h = 0; h < SRV_HEADS; h++) begin
    int after = 0;
    int nonzero = 0;
    foreach (srv_head_data[h][k]) begin
      logic [63:0] record = srv_head_data[h][k];
      if (srv_head_cycle[h][k] < written + 256) continue;
      after++;
      check(record[SRV_REC_LPOS_ERASED], $sformatf(
            "scope: head %0d record %016h in cycle %0d after the SRV_FRAME_CFG write through head 2 has its LPOS bit unerased",
            h,
            record,
            srv_head_cycle[h][k]
            ));
      if (!record[SRV_REC_PES1_VALID] || !record[SRV_REC_PES2_VALID]) continue;
      if (srv_signed16(
              record, SRV_REC_PES1_LSB
          ) != 0 || srv_signed16(
              record, SRV_REC_PES2_LSB
          ) != 0)
        nonzero++;
    end
    check(after >= 3, $sformatf("scope: head %0d sent %0d records after the writes", h, after));
    if (h == 1)
      check(nonzero == 0, $sformatf(
            "scope: head 1 sent %0d position samples other than 0 with PES_K 0", nonzero));
    else
      check(nonzero > 0, $sformatf(
            "scope: head %0d sent only position samples of 0 after head 1's PES_K write", h));
    // the position of head 1 is 0, so its PES is not compared with the truth
    check(srv_check_run(
          h, srv_run_start[h], srv_head_data[h].size(), (h == 1) ? 0.0 : SrvPesTol, "scope") == 0,
          $sformatf("scope: head %0d missed frames", h));
  end
  srv_check_counts(0, 0, 0, "scope");
  srv_finish();
endtask

// SRV_LAST_LO and SRV_LAST_HI. Before the first record both read 0, and
// after a block reset HI reads 0 until the first LO read, also while records
// arrive. HI then returns the upper half of the record whose lower half the
// last LO read returned, while further records arrive, through any head's
// address. TREADY stays high, so the record in the register is the last one
// taken from the stream by the cycle after the read.
task automatic test_srv_last();
  rft_tb_rng pick = new(64'(seed) * 23 + 53);
  longint since;
  apb_read_check(srv_addr(1, R_SRV_LAST_HI), 32'h0);
  apb_read_check(srv_addr(2, R_SRV_LAST_LO), 32'h0);
  apb_read_check(srv_addr(3, R_SRV_LAST_HI), 32'h0);
  apply_reset(6);
  since = cycle;
  srv_plan_heads(15, 12.0, 2, 20.0, pick);
  for (int h = 0; h < SRV_HEADS; h++) srv_enable(h);
  srv_wait_all(3, srv_limit(12.0, 3));
  while (srv_rec_data.size() < 2 && cycle < srv_limit(12.0, 2)) @(posedge clk);
  check(srv_rec_data.size() >= 2, "last: no record");
  apb_read_check(srv_addr(0, R_SRV_LAST_HI), 32'h0);
  for (int k = 0; k < 8; k++) begin
    logic [31:0] low;
    logic [63:0] expected;
    int taken;
    longint limit = srv_limit(12.0, 3);
    apb_read(srv_addr(k % SRV_HEADS, R_SRV_LAST_LO), low);
    expected = srv_last_taken(since, apb.setup_cycle + 1);
    check(low == expected[31:0], $sformatf(
          "last: SRV_LAST_LO read %0d is %08h, the last record taken %016h", k, low, expected));
    // several records later, or none on every other read
    taken = srv_rec_data.size();
    while (k % 2 == 0 && srv_rec_data.size() < taken + 5 && cycle < limit) @(posedge clk);
    check(srv_rec_data.size() > taken || k % 2 == 1, "last: no new record after the LO read");
    apb_read_check(srv_addr((k + 1) % SRV_HEADS, R_SRV_LAST_HI), expected[63:32]);
    apb_read_check(srv_addr((k + 3) % SRV_HEADS, R_SRV_LAST_HI), expected[63:32]);
  end
  srv_drain();
  srv_check_all(SrvPesTol, "last");
  srv_check_counts(0, 0, 0, "last");
  srv_finish();
endtask

// Block event counters. Four heads run at 12 m/s, heads 1 and 3 each lose a
// burst. The counters hold the events of every head, read the same through
// every head's address, and a write through any head's address clears
// them while records arrive. Then head 0 alone runs four times from a
// block reset on the same samples, and its second record, made in cycle e,
// is met by a write to SRV_COUNT_FRAMES whose edge ends cycle e - 1, e and
// e + 1: the counter reads 1, 1 (the event in the write's cycle wins) and
// 0. Saturation at 0xFFFF needs 65,535 events, a frame each, and is not
// reached here.
task automatic test_srv_counts();
  rft_tb_rng pick = new(64'(seed) * 19 + 59);
  longint cleared;
  longint event_offset = -1;
  logic [31:0] value;
  srv_plan_heads(15, 12.0, 2, 20.0, pick);
  srv[1].drop_burst(srv_frame_ahead(1, 5), 1);
  srv[3].drop_burst(srv_frame_ahead(3, 7), 2);
  for (int h = 0; h < SRV_HEADS; h++) srv_enable(h);
  srv_wait_all(10, srv_limit(12.0, 10));
  srv_drain();
  srv_check_all(SrvPesTol, "counts");
  check(
      srv_bad_frames[0] == 0 && srv_bad_frames[1] == 1 && srv_bad_frames[2] == 0 &&
        srv_bad_frames[3] == 1,
      "counts: the bad frames are not those of the dropped bursts");
  srv_check_counts(2, 0, 0, "counts");
  for (int e = 0; e < SRV_NUM_COUNTS; e++) begin
    logic [31:0] first;
    apb_read(srv_addr(0, R_SRV_COUNT_BASE + 12'(4 * e)), first);
    for (int h = 1; h < SRV_HEADS; h++)
    apb_read_check(srv_addr(h, R_SRV_COUNT_BASE + 12'(4 * e)), first);
  end
  apb_write(srv_addr(2, R_SRV_COUNT_BASE + 12'(4 * SRV_EVT_BAD)), 32'h0);
  apb_read_check(srv_addr(1, R_SRV_COUNT_BASE + 12'(4 * SRV_EVT_BAD)), 32'h0);

  // a clear while records arrive: the counter holds the records made from
  // the write's effect on, taken one cycle later
  apb_write(srv_addr(3, R_SRV_COUNT_BASE + 12'(4 * SRV_EVT_FRAME)), 32'h0);
  cleared = apb.setup_cycle;
  srv_wait_all(srv[0].frames_done + 3, srv_limit(12.0, 3));
  apb_read(srv_addr(1, R_SRV_COUNT_BASE + 12'(4 * SRV_EVT_FRAME)), value);
  check(value == srv_taken_between(cleared + 2, apb.setup_cycle + 1) && value > 0, $sformatf(
        "counts: FRAMES count %0d after a clear, %0d records made since",
        value,
        srv_taken_between(
            cleared + 2, apb.setup_cycle + 1
        )
        ));

  // the write in the event's cycle
  for (int run = 0; run < 4; run++) begin
    rft_tb_rng again = new(64'(seed) * 17 + 61);
    longint start;
    apply_reset(6);
    for (int h = 0; h < SRV_HEADS; h++) begin
      srv[h].close_truth();
      srv[h] = new(h, 64'(seed) * 7_777_777 + 64'(h) * 1013 + 5);
      srv_kind[h] = SrvIdle;
      srv_head_data[h].delete();
      srv_head_cycle[h].delete();
      srv_count_base[h] = 0;
    end
    srv_truth_on = 1'b0;
    start = reset_release + 64 + ((4 - (reset_release + 64 - srv_phase) % 4) % 4);
    srv_wait_cycle(start);
    srv_plan_heads(1, 12.0, 0, 20.0, again);
    srv_enable(0);
    if (run == 0) begin
      srv_wait_frames(0, 5, srv_limit(12.0, 5));
      while (srv_head_data[0].size() < 2 && cycle < srv_limit(12.0, 2)) @(posedge clk);
      check(srv_head_data[0].size() >= 2, "counts: head 0 sent fewer than two records");
      if (srv_head_data[0].size() < 2) break;
      event_offset = srv_head_cycle[0][1] - 1 - start;
    end else begin
      // setup in cycle S, edge at the end of S + 1 = e + run - 2
      srv_wait_cycle(start + event_offset + run - 2 - 1);
      apb_write(srv_addr(run, R_SRV_COUNT_BASE + 12'(4 * SRV_EVT_FRAME)), 32'h0);
      check(apb.setup_cycle == start + event_offset + run - 3, $sformatf(
            "counts: clear set up in cycle %0d, aimed at %0d",
            apb.setup_cycle,
            start + event_offset + run - 3
            ));
      check(srv_head_data[0].size() == 2 && srv_head_cycle[0][1] - 1 - start == event_offset,
            $sformatf(
            "counts: the repeated run made its second record in cycle %0d after its start, the first run in %0d",
            (srv_head_data[0].size() >= 2) ? srv_head_cycle[0][1] - 1 - start : -1,
            event_offset
            ));
      apb_read(srv_addr((run + 1) % SRV_HEADS, R_SRV_COUNT_BASE + 12'(4 * SRV_EVT_FRAME)), value);
      check(value == ((run == 3) ? 32'h0 : 32'h1), $sformatf(
            "counts: FRAMES count %0d after a clear whose edge ends cycle e%s, expected %0d",
            value,
            (run == 1) ? " - 1" : (run == 2) ? "" : " + 1",
            (run == 3) ? 0 : 1
            ));
    end
  end
  srv_drain();
  srv_finish();
endtask

task automatic run_servo_test(output bit found);
  real speed;
  real snr;
  int  reverse;
  int  heads;
  int  frames;
  int  words;
  int  dropouts;
  if (!$value$plusargs("srv_speed=%f", speed)) speed = 12.0;
  if (!$value$plusargs("srv_snr=%f", snr)) snr = 20.0;
  if (!$value$plusargs("srv_reverse=%d", reverse)) reverse = 0;
  if (!$value$plusargs("srv_heads=%d", heads)) heads = 15;
  if (!$value$plusargs("srv_frames=%d", frames)) frames = srv_frames_for(speed, 30);
  if (!$value$plusargs("srv_words=%d", words)) words = 2;
  if (!$value$plusargs("srv_dropouts=%d", dropouts)) dropouts = 1;
  found = 1'b1;
  case (test_name)
    "srv_run": test_srv_run(heads, speed, reverse, frames, snr, SrvPesTol);
    "srv_ramp": test_srv_ramp(1'b0);
    "srv_ramp_full": test_srv_ramp(1'b1);
    "srv_acquire": test_srv_acquire(speed);
    "srv_dropout": test_srv_dropout(reverse);
    "srv_loss": test_srv_loss();
    "srv_disable": test_srv_disable();
    "srv_isolation": test_srv_isolation();
    "srv_lpos": test_srv_lpos(reverse, words, snr, dropouts != 0);
    "srv_backpressure": test_srv_backpressure();
    "srv_overflow": test_srv_overflow();
    "srv_reset_block": test_srv_reset_block();
    "srv_reset_enable": test_srv_reset_enable();
    "srv_regs": test_srv_regs();
    "srv_realign": test_srv_realign();
    "srv_scope": test_srv_scope();
    "srv_last": test_srv_last();
    "srv_counts": test_srv_counts();
    default: found = 1'b0;
  endcase
endtask

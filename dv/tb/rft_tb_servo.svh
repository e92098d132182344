// Servo pattern of one servo reader: the stripes of the timing-based format
// with LPOS words, the tape's longitudinal and lateral motion, and the flux
// readback as ADC codes. Lengths are in um, speeds in m/s (um/us), and time
// in clock cycles from base_cycle on.

class rft_tb_servo;
  // format
  localparam int Bursts = 4;
  localparam int FrameStripes = 18;
  localparam int WordFrames = 36;
  localparam real CycleUs = 0.003;
  localparam real Window = 15.0;
  localparam real TwoPi = 6.283185307179586;
  localparam real Degree = 0.017453292519943295;

  real                   theta_deg;
  real                   d0_um;
  real                   pitch_um;
  real                   stripe_um;
  real                   ac_um;
  real                   frame_um;
  real                   lpos_um;
  real                   tan_theta;
  int                    burst_size     [Bursts];
  int                    burst_first    [Bursts];
  int                    burst_sign     [Bursts];

  // reader and readback
  int                    head;
  bit                    reverse;
  real                   pw50_um;
  real                   amplitude;
  real                   noise_rms;
  real                   dc;
  longint                base_cycle;

  // LPOS words: frame word_origin carries the first sync bit of word 0
  int                    word_origin;
  logic            [7:0] sync;
  longint unsigned       word_seed;

  // Speed knots (cycle from base, m/s), linear in between and held outside,
  // times a slow relative wander, and kept within 1 to 12 m/s
  longint                speed_cycle    [     $];
  real                   speed_value    [     $];
  real                   wander_rel;
  real                   wander_cycles;
  real                   speed_min;
  real                   speed_max;

  // lateral offset: constant, runout sinusoid and ramped steps, within
  // y_limit
  real                   y_offset;
  real                   runout_um;
  real                   runout_cycles;
  real                   runout_phase;
  longint                step_cycle     [     $];
  longint                step_cycles    [     $];
  real                   step_um        [     $];
  real                   y_limit;

  // amplitude steps (cycle from base, scale), and stripes removed per frame
  longint                amp_cycle      [     $];
  real                   amp_scale      [     $];
  int                    drop_mask[int];

  // motion state
  real                   x_start;
  real                   x;
  real                   y;
  real                   speed;
  longint                last_cycle;
  bit                    started;
  rft_tb_rng             noise_rng;

  // Truth events of a frame in the order of x: A1, A-B midpoint, C1, C-D
  // midpoint, D4. A frame is listed once the reader has passed all five.
  localparam int Events = 5;
  real event_offset     [Events];
  int  event_sign       [Events];
  int  next_frame;
  int  next_event;
  bit  frame_whole;
  real event_cycle      [Events];
  real event_y          [Events];
  real event_speed      [Events];
  real prev_gap;

  // frames listed, and the words written to file
  int  frames_done;
  int  frame_index      [     $];
  real frame_first      [     $];
  real frame_last       [     $];
  real frame_a1         [     $];
  real frame_c1         [     $];
  real frame_y_ab       [     $];
  real frame_y_cd       [     $];
  real frame_speed      [     $];
  bit  frame_lpos       [     $];
  int  frame_drop       [     $];
  bit  word_listed[int];
  bit  lpos_cache[int];
  int  fd_truth;
  int  fd_lpos;

  function new(int reader, longint unsigned seed);
    head = reader;
    theta_deg = 6.0;
    d0_um = 50.0;
    pitch_um = 5.0;
    stripe_um = 2.1;
    ac_um = 100.0;
    frame_um = 200.0;
    lpos_um = 0.25;
    burst_size = '{5, 5, 4, 4};
    burst_sign = '{1, -1, 1, -1};
    reverse = 1'b0;
    pw50_um = 1.0;
    amplitude = 80.0;
    noise_rms = 4.0;
    dc = 0.0;
    base_cycle = 0;
    word_origin = 0;
    sync = 8'hE8;
    word_seed = seed ^ 64'h2545_F491_4F6C_DD1D;
    wander_rel = 0.0;
    wander_cycles = 1.0e6;
    speed_min = 1.0;
    speed_max = 12.0;
    y_offset = 0.0;
    runout_um = 0.0;
    runout_cycles = 1.0e6;
    runout_phase = 0.0;
    y_limit = 40.0;
    x_start = 0.0;
    noise_rng = new(seed);
    fd_truth = 0;
    fd_lpos = 0;
    set_speed(4.0);
    update_geometry();
  endfunction

  function void update_geometry();
    tan_theta = $tan(theta_deg * Degree);
    burst_first = '{0, 0, 0, 0};
    event_offset[0] = 0.0;
    event_offset[1] = (2.0 * pitch_um * (burst_size[0] - 1) + 2.0 * d0_um) / 4.0;
    event_offset[2] = ac_um;
    event_offset[3] = ac_um + event_offset[1] - pitch_um / 2.0;
    event_offset[4] = ac_um + d0_um + pitch_um * (burst_size[3] - 1);
    event_sign = '{1, 0, 1, 0, -1};
  endfunction

  // profiles
  function void set_speed(real value);
    speed_cycle.delete();
    speed_value.delete();
    speed_cycle.push_back(0);
    speed_value.push_back(value);
  endfunction

  function void add_speed_knot(longint at_cycle, real value);
    speed_cycle.push_back(at_cycle);
    speed_value.push_back(value);
  endfunction

  function void add_step(longint at_cycle, longint ramp_cycles, real delta_um);
    step_cycle.push_back(at_cycle);
    step_cycles.push_back(ramp_cycles);
    step_um.push_back(delta_um);
  endfunction

  function void add_amplitude(longint at_cycle, real scale);
    amp_cycle.push_back(at_cycle);
    amp_scale.push_back(scale);
  endfunction

  function void drop_stripe(int frame, int burst, int stripe);
    int bit_index = 0;
    for (int b = 0; b < burst; b++) bit_index += burst_size[b];
    bit_index += stripe - 1;
    if (!drop_mask.exists(frame)) drop_mask[frame] = 0;
    drop_mask[frame] |= 1 << bit_index;
  endfunction

  function void drop_burst(int frame, int burst);
    for (int i = 1; i <= burst_size[burst]; i++) drop_stripe(frame, burst, i);
  endfunction

  // frames and cycles of the pattern
  function int frame_of_x(real at_x);
    return int'($floor(at_x / frame_um));
  endfunction

  function real speed_at(longint at_cycle);
    longint t = at_cycle - base_cycle;
    real    value = speed_value[0];
    for (int i = 1; i < speed_cycle.size(); i++) begin
      if (t >= speed_cycle[i]) value = speed_value[i];
      else if (t > speed_cycle[i-1]) begin
        value = speed_value[i-1] + (speed_value[i] - speed_value[i-1]) *
            real'(t - speed_cycle[i-1]) / real'(speed_cycle[i] - speed_cycle[i-1]);
        break;
      end else break;
    end
    value *= 1.0 + wander_rel * $sin(TwoPi * real'(t) / wander_cycles);
    if (value < speed_min) value = speed_min;
    if (value > speed_max) value = speed_max;
    return value;
  endfunction

  function real y_at(longint at_cycle);
    longint t = at_cycle - base_cycle;
    real    value = y_offset + runout_um * $sin(TwoPi * real'(t) / runout_cycles + runout_phase);
    foreach (step_cycle[i]) begin
      if (t >= step_cycle[i] + step_cycles[i]) value += step_um[i];
      else if (t > step_cycle[i])
        value += step_um[i] * real'(t - step_cycle[i]) / real'(step_cycles[i]);
    end
    if (value > y_limit) value = y_limit;
    if (value < -y_limit) value = -y_limit;
    return value;
  endfunction

  function real amplitude_at(longint at_cycle);
    longint t = at_cycle - base_cycle;
    real    value = amplitude;
    foreach (amp_cycle[i]) if (t >= amp_cycle[i]) value = amplitude * amp_scale[i];
    return value;
  endfunction

  // LPOS
  function logic [27:0] word_data(int word);
    rft_tb_rng pick = new(word_seed ^ (64'(word) * 64'h9E37_79B9_7F4A_7C15));
    return 28'(pick.below(32'h1000_0000));
  endfunction

  function void word_of_frame(int frame, output int word, output int position);
    int offset = frame - word_origin;
    word = (offset >= 0) ? offset / WordFrames : -((-offset + WordFrames - 1) / WordFrames);
    position = offset - word * WordFrames;
  endfunction

  function bit lpos_bit(int frame);
    int          word;
    int          position;
    logic [27:0] data;
    if (lpos_cache.exists(frame)) return lpos_cache[frame];
    word_of_frame(frame, word, position);
    if (position < 8) lpos_cache[frame] = sync[7-position];
    else begin
      data = word_data(word);
      lpos_cache[frame] = data[27-(position-8)];
    end
    return lpos_cache[frame];
  endfunction

  function real stripe_centre(int frame, int burst, int stripe);
    real centre = frame_um * real'(frame) + pitch_um * real'(stripe - 1) +
        real'(burst_sign[burst]) * y * tan_theta;
    if (burst == 1) centre += d0_um;
    if (burst == 2) centre += ac_um;
    if (burst == 3) centre += ac_um + d0_um;
    if (burst < 2 && (stripe == 2 || stripe == 4)) begin
      bit one = lpos_bit(frame);
      centre += ((stripe == 2) == one) ? -lpos_um : lpos_um;
    end
    return centre;
  endfunction

  function real lorentz(real offset);
    real u = 2.0 * offset / pw50_um;
    return 1.0 / (1.0 + u * u);
  endfunction

  // flux readback at the reader's present x and y, before gain and noise
  function real readback();
    real sum = 0.0;
    int  low = frame_of_x(x - Window - ac_um - d0_um - 25.0);
    int  high = frame_of_x(x + Window + 5.0);
    for (int frame = low; frame <= high; frame++) begin
      int mask = drop_mask.exists(frame) ? drop_mask[frame] : 0;
      int bit_index = 0;
      for (int burst = 0; burst < Bursts; burst++) begin
        real base = frame_um * real'(frame) + ((burst % 2 == 1) ? d0_um : 0.0) + ((burst >= 2) ? ac_um : 0.0);
        if (x < base - 5.0 - Window || x > base + 25.0 + Window) begin
          bit_index += burst_size[burst];
          continue;
        end
        for (int stripe = 1; stripe <= burst_size[burst]; stripe++) begin
          if (!mask[bit_index]) begin
            real centre = stripe_centre(frame, burst, stripe);
            sum += lorentz(
                x - (centre - stripe_um / 2.0)
            ) - lorentz(
                x - (centre + stripe_um / 2.0)
            );
          end
          bit_index++;
        end
      end
    end
    return sum;
  endfunction

  // first truth event ahead of the reader
  function void find_next_event();
    int frame = frame_of_x(x) - 1;
    if (reverse) frame += 2;
    next_frame = frame;
    next_event = reverse ? Events - 1 : 0;
    while (passed(event_gap(next_frame, next_event))) advance_event();
    frame_whole = (next_event == (reverse ? Events - 1 : 0));
    prev_gap = event_gap(next_frame, next_event);
  endfunction

  function real event_gap(int frame, int index);
    real position = frame_um * real'(frame) + event_offset[index] +
        real'(event_sign[index]) * y * tan_theta;
    return reverse ? position - x : x - position;
  endfunction

  function bit passed(real gap);
    return gap >= 0.0;
  endfunction

  function void advance_event();
    if (!reverse) begin
      next_event++;
      if (next_event == Events) begin
        next_event = 0;
        next_frame++;
      end
    end else begin
      next_event--;
      if (next_event < 0) begin
        next_event = Events - 1;
        next_frame--;
      end
    end
  endfunction

  // Advances the tape to at_cycle and returns the ADC code that the reader
  // gives there. Calls come in rising cycle order.
  function int sample (longint at_cycle);
    real previous_y;
    real previous_speed;
    real value;
    int  code;
    if (!started) begin
      started = 1'b1;
      last_cycle = at_cycle;
      x = x_start;
      y = y_at(at_cycle);
      speed = speed_at(at_cycle);
      find_next_event();
    end else begin
      previous_y = y;
      previous_speed = speed;
      y = y_at(at_cycle);
      speed = speed_at(at_cycle);
      x += (reverse ? -1.0 : 1.0) * 0.5 * (previous_speed + speed) * CycleUs *
          real'(at_cycle - last_cycle);
      track_events(at_cycle, previous_y, previous_speed);
      last_cycle = at_cycle;
    end
    value = amplitude_at(at_cycle) * readback() + dc + noise_rms * noise_rng.gauss();
    code  = int'($floor(value + 0.5));
    if (code > 127) code = 127;
    if (code < -128) code = -128;
    return code;
  endfunction

  // a reader over erased tape: offset and noise only
  function int noise_sample();
    int code = int'($floor(dc + noise_rms * noise_rng.gauss() + 0.5));
    if (code > 127) code = 127;
    if (code < -128) code = -128;
    return code;
  endfunction

  function void track_events(longint at_cycle, real previous_y, real previous_speed);
    real gap = event_gap(next_frame, next_event);
    while (passed(
        gap
    )) begin
      real fraction = (prev_gap < gap) ? -prev_gap / (gap - prev_gap) : 0.0;
      if (fraction < 0.0) fraction = 0.0;
      event_cycle[next_event] = real'(last_cycle) + fraction * real'(at_cycle - last_cycle);
      event_y[next_event] = previous_y + fraction * (y - previous_y);
      event_speed[next_event] = previous_speed + fraction * (speed - previous_speed);
      if (next_event == (reverse ? 0 : Events - 1)) begin
        if (frame_whole) list_frame(next_frame);
        frame_whole = 1'b1;
      end
      advance_event();
      // the next event is at least 30 um ahead, so it was not passed before
      prev_gap = event_gap(next_frame, next_event);
      gap = prev_gap;
    end
    prev_gap = gap;
  endfunction

  function void list_frame(int frame);
    int first = reverse ? Events - 1 : 0;
    int last = reverse ? 0 : Events - 1;
    int mask = drop_mask.exists(frame) ? drop_mask[frame] : 0;
    int word;
    int position;
    frame_index.push_back(frame);
    frame_first.push_back(event_cycle[first]);
    frame_last.push_back(event_cycle[last]);
    frame_a1.push_back(event_cycle[0]);
    frame_c1.push_back(event_cycle[2]);
    frame_y_ab.push_back(event_y[1]);
    frame_y_cd.push_back(event_y[3]);
    frame_speed.push_back(event_speed[1]);
    frame_lpos.push_back(lpos_bit(frame));
    frame_drop.push_back(mask);
    frames_done++;
    if (fd_truth != 0)
      $fdisplay(
          fd_truth,
          "%0d %.4f %.4f %.4f %.4f %.4f %.4f %.4f %.5f %0d %s %0h",
          frame,
          frame_um * real'(frame) + event_y[0] * tan_theta,
          event_cycle[0],
          event_cycle[2],
          event_cycle[first],
          event_cycle[last],
          event_y[1],
          event_y[3],
          event_speed[1],
          lpos_bit(
              frame
          ),
          reverse ? "R" : "F",
          mask
      );
    word_of_frame(frame, word, position);
    if (fd_lpos != 0 && !word_listed.exists(word)) begin
      word_listed[word] = 1'b1;
      $fdisplay(fd_lpos, "%0d %0d %07h %02h", word, word_origin + word * WordFrames, word_data(word
                ), sync);
    end
  endfunction

  function void open_truth(string folder, longint unsigned seed);
    fd_truth = $fopen($sformatf("%s/servo_truth_h%0d.txt", folder, head), "w");
    fd_lpos  = $fopen($sformatf("%s/servo_lpos_h%0d.txt", folder, head), "w");
    if (fd_truth == 0) return;
    $fdisplay(fd_truth, "# head %0d", head);
    $fdisplay(fd_truth, "# direction %s", reverse ? "R" : "F");
    $fdisplay(fd_truth, "# pw50_um %.4f", pw50_um);
    $fdisplay(fd_truth, "# noise_rms %.4f", noise_rms);
    $fdisplay(fd_truth, "# amplitude %.4f", amplitude);
    $fdisplay(fd_truth, "# seed %0d", seed);
    $fdisplay(fd_truth, "# columns frame x_a1_um cycle_a1 cycle_c1 cycle_first cycle_last %s",
              "y_ab_um y_cd_um speed_ms lpos dir drop");
  endfunction

  function void close_truth();
    if (fd_truth != 0) $fclose(fd_truth);
    if (fd_lpos != 0) $fclose(fd_lpos);
    fd_truth = 0;
    fd_lpos  = 0;
  endfunction

  // A stripe missing between two others of the last burst to arrive splits
  // the burst, and its tail comes before the next frame's window opens, as
  // a stray burst of that frame
  function bit spoils_next(int mask);
    int burst = reverse ? 0 : Bursts - 1;
    int first_bit = 0;
    bit present_before = 1'b0;
    bit gap = 1'b0;
    for (int b = 0; b < burst; b++) first_bit += burst_size[b];
    for (int i = 0; i < burst_size[burst]; i++) begin
      if (mask[first_bit+i] && present_before) gap = 1'b1;
      if (mask[first_bit+i]) continue;
      if (gap) return 1'b1;
      present_before = 1'b1;
    end
    return 1'b0;
  endfunction

  // the listed frame whose last stripe came last before a cycle, or -1
  function int frame_before(real at_cycle);
    int found = -1;
    foreach (frame_last[i]) if (frame_last[i] < at_cycle) found = i;
    return found;
  endfunction
endclass

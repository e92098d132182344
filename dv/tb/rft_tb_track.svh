// Head, media and AFE of one track. Time is counted in the track's own
// samples, one per lane frame, and every transition is placed on the bit grid
// set by start_grid() before any bit is pushed.

class rft_tb_track;
  int        gtrack;
  rft_tb_rng rng;
  rft_tb_rng noise_rng;
  int        anchor;
  bit        anchored;

  // media
  real       bit_period;
  real       pw50;
  real       amp;
  real       jitter;
  real       jitter_close;
  real       width_noise;
  real       width_close;
  real       noise;
  real       asym;
  real       dc;
  real       wander_amp;
  real       wander_period;

  // Tape speed relative to the bit period that the track was set up for.
  // The speed is (1 + speed_offset) until ramp_start, then grows by the
  // factor (1 + ramp_delta) over ramp_len bits at a constant relative slope
  // and stays there.
  real       speed_offset;
  real       ramp_start;
  real       ramp_len;
  real       ramp_delta;

  // head amplitude error in dB, which no equalizer design knows of
  real       gain_error_db;

  // In place of the head, a channel whose sample at each bit centre is
  // amp * (taps[0] * a_k + taps[1] * a_k-1 + taps[2] * a_k-2), with
  // raised-cosine interpolation between the centres and no transition noise
  bit        sampled_target;
  real       sampled_taps        [3];

  // Noise of the sampled-target channel at the cell centres, in ADC codes:
  // symbol_sigma * (w_k + symbol_colour * w_k-1) of white w, times
  // symbol_edge_gain where a bit differs from the one before. Each
  // bit carries its own as a raised-cosine pulse, so no noise lies where
  // no bit is written.
  real       symbol_sigma;
  real       symbol_colour;
  real       symbol_edge_gain;
  real       symbol_white;

  // AFE: latency in frames, and the anti-alias filter, whose Lorentzian
  // response of afe_width samples adds to every transition's width
  int        afe_latency;
  real       afe_width;
  real       vga_db_per_code;
  int        vga_unity;
  int        ofs_sign;
  int        vga_code;
  int        ofs_code;
  int        pend_frame          [$];
  int        pend_vga            [$];
  int        pend_ofs            [$];

  // dropouts, asperities and forced ADC codes
  real       drop_start          [$];
  real       drop_end            [$];
  real       drop_depth          [$];
  real       ta_start            [$];
  real       ta_height           [$];
  real       ta_decay            [$];
  int        clip_frame          [$];
  int        clip_code           [$];

  // transitions still in reach of the read head
  real       tr_time             [$];
  real       tr_sign             [$];
  real       tr_width            [$];
  real       tr_noise            [$];
  real       cell_start          [$];
  int        level;
  real       grid_pos;
  longint    bits_pushed;
  bit        prev_was_transition;
  int        last_code;

  // The first frames of a run carry neither signal nor noise, so that the
  // run does not depend on when the test placed its sector
  localparam int QuietFrames = 8;
  localparam real Window = 12.0;
  localparam real TwoPi = 6.283185307179586;
  localparam real Pi = 3.141592653589793;
  localparam real RollOff = 0.5;

  function new(int gtrack_index, longint unsigned seed);
    gtrack = gtrack_index;
    rng = new(seed);
    noise_rng = new(seed ^ 64'h0123_4567_89AB_CDEF);
    anchor = 0;
    anchored = 1'b1;
    bit_period = 4.0;
    pw50 = 0.5;
    amp = 80.0;
    jitter = 0.0;
    jitter_close = 0.0;
    width_noise = 0.0;
    width_close = 0.0;
    noise = 0.0;
    asym = 0.0;
    dc = 0.0;
    wander_amp = 0.0;
    wander_period = 1000.0;
    afe_width = 2.0;
    speed_offset = 0.0;
    gain_error_db = 0.0;
    sampled_target = 1'b0;
    sampled_taps = '{1.0, 0.0, 0.0};
    symbol_sigma = 0.0;
    symbol_colour = 0.0;
    symbol_edge_gain = 1.0;
    symbol_white = 0.0;
    vga_db_per_code = 20.0 * $log10(2.0) / 16.0;
    vga_unity = 128;
    ramp_start = 0.0;
    ramp_len = 0.0;
    ramp_delta = 0.0;
    afe_latency = 2;
    ofs_sign = -1;
    vga_code = 128;
    ofs_code = 0;
    level = -1;
    grid_pos = 0.0;
    bits_pushed = 0;
    prev_was_transition = 0;
    last_code = 0;
  endfunction

  // Bit grid and stream. The anchor frame is the first sample of the
  // track's run, and the noise of every later sample depends only on its
  // distance from it.
  function void start_grid(int anchor_frame, real first_cell, longint unsigned seed);
    anchor = anchor_frame;
    anchored = 1'b1;
    grid_pos = first_cell;
    rng = new(seed);
    noise_rng = new(seed ^ 64'h0123_4567_89AB_CDEF);
    tr_time.delete();
    tr_sign.delete();
    tr_width.delete();
    tr_noise.delete();
    cell_start.delete();
    symbol_white = 0.0;
    level = -1;
    bits_pushed = 0;
    prev_was_transition = 0;
  endfunction

  function real speed_factor(longint index);
    real x = 0.0;
    if (ramp_len > 0.0 && real'(index) >= ramp_start) begin
      x = (real'(index) - ramp_start) / ramp_len;
      if (x > 1.0) x = 1.0;
    end
    return (1.0 + speed_offset) * ((1.0 + ramp_delta) ** x);
  endfunction

  // Transitions after a transition one bit earlier get extra jitter and
  // extra width noise, as written transitions that crowd each other do
  function void push_bit(bit value);
    int  symbol;
    real period;
    real sigma;
    real width_sigma;
    symbol = value ? 1 : -1;
    period = bit_period / speed_factor(bits_pushed);
    cell_start.push_back(grid_pos);
    // every bit is a symbol at its cell centre, and the width holds the period
    if (sampled_target) begin
      real extra = 0.0;
      if (symbol_sigma > 0.0) begin
        real white = rng.gauss();
        extra = symbol_sigma * (white + symbol_colour * symbol_white);
        if (symbol != level) extra = extra * symbol_edge_gain;
        symbol_white = white;
      end
      tr_time.push_back(grid_pos + 0.5 * period);
      tr_sign.push_back(real'(symbol));
      tr_width.push_back(period);
      tr_noise.push_back(extra);
    end else if (symbol != level) begin
      sigma = prev_was_transition ? jitter + jitter_close : jitter;
      width_sigma = prev_was_transition ? width_noise + width_close : width_noise;
      tr_time.push_back(grid_pos + sigma * period * rng.gauss());
      tr_sign.push_back(real'(symbol));
      tr_width.push_back(pw50 * period * (1.0 + width_sigma * rng.gauss()) + afe_width);
      tr_noise.push_back(0.0);
      prev_was_transition = 1;
    end else begin
      prev_was_transition = 0;
    end
    level = symbol;
    grid_pos += period;
    bits_pushed++;
  endfunction

  // no signal and no noise until the next start_grid()
  function void quiet();
    anchored = 1'b0;
    tr_time.delete();
    tr_sign.delete();
    tr_width.delete();
    tr_noise.delete();
  endfunction

  // skip cells without writing, as an erased gap on tape
  function void push_gap(int cells);
    for (int i = 0; i < cells; i++) begin
      cell_start.push_back(grid_pos);
      grid_pos += bit_period / speed_factor(bits_pushed);
      bits_pushed++;
    end
    prev_was_transition = 0;
  endfunction

  // events
  function void add_dropout(real start, real length, real depth);
    drop_start.push_back(start);
    drop_end.push_back(start + length);
    drop_depth.push_back(depth);
  endfunction

  function void add_asperity(real start, real height, real decay);
    ta_start.push_back(start);
    ta_height.push_back(height);
    ta_decay.push_back(decay);
  endfunction

  function void add_clip(int frame, int code);
    clip_frame.push_back(frame);
    clip_code.push_back(code);
  endfunction

  function void afe_update(int frame, int vga, int ofs);
    pend_frame.push_back(frame + afe_latency);
    pend_vga.push_back(vga);
    pend_ofs.push_back(ofs);
  endfunction

  // Sampled pulse of one bit, for the equalizer design: the response at
  // phase cells after the start of a lone +1 cell, from the mean width
  function real pulse(real cells);
    real w = pw50 * bit_period + afe_width;
    real x0 = 2.0 * cells * bit_period / w;
    real x1 = 2.0 * (cells - 1.0) * bit_period / w;
    if (sampled_target) return amp * target_response(cells - 0.5);
    return amp * (1.0 / (1.0 + x0 * x0) - 1.0 / (1.0 + x1 * x1)) / 2.0;
  endfunction

  // raised-cosine pulse, x in bits
  function real raised_cosine(real x);
    real denominator = 1.0 - 4.0 * RollOff * RollOff * x * x;
    real sinc = (x == 0.0) ? 1.0 : $sin(Pi * x) / (Pi * x);
    if (denominator > -1.0e-9 && denominator < 1.0e-9)
      return 0.25 * Pi * $sin(0.5 * Pi / RollOff) / (0.5 * Pi / RollOff);
    return sinc * $cos(Pi * RollOff * x) / denominator;
  endfunction

  // response of one symbol, x in bits from its cell centre
  function real target_response(real x);
    real sum = 0.0;
    for (int i = 0; i < 3; i++) sum += sampled_taps[i] * raised_cosine(x - real'(i));
    return sum;
  endfunction

  // The same pulse as the cubic interpolator gives it for a strobe that
  // falls mu samples after an ADC sample, from the four samples around it
  function real pulse_interpolated(real cells, real mu);
    real weight[4];
    real sum = 0.0;
    weight[0] = -mu * (mu - 1.0) * (mu - 2.0) / 6.0;
    weight[1] = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0;
    weight[2] = -(mu + 1.0) * mu * (mu - 2.0) / 2.0;
    weight[3] = (mu + 1.0) * mu * (mu - 1.0) / 6.0;
    for (int k = 0; k < 4; k++) sum += weight[k] * pulse(cells + (real'(k - 1) - mu) / bit_period);
    return sum;
  endfunction

  // readback at time t, in ADC codes at unity VGA gain
  function real readback(real t);
    real sum, x, w;
    while (tr_time.size() > 0 && tr_time[0] < t - Window * tr_width[0]) begin
      void'(tr_time.pop_front());
      void'(tr_sign.pop_front());
      void'(tr_width.pop_front());
      void'(tr_noise.pop_front());
    end
    sum = 0.0;
    if (sampled_target) begin
      real extra = 0.0;
      foreach (tr_time[i]) begin
        x = (t - tr_time[i]) / tr_width[i];
        if (x < -Window) break;
        sum += tr_sign[i] * target_response(x);
        if (tr_noise[i] != 0.0) extra += tr_noise[i] * raised_cosine(x);
      end
      return amp * sum + extra;
    end
    // A narrow transition can leave the window behind a wider, older one
    // that is still in reach, so it is skipped, never taken as the end.
    foreach (tr_time[i]) begin
      w = tr_width[i];
      x = 2.0 * (t - tr_time[i]) / w;
      if (x <= 2.0 * Window) sum += tr_sign[i] / (1.0 + x * x);
    end
    return amp * sum;
  endfunction

  function real dropout_gain(real t);
    real gain = 1.0;
    foreach (drop_start[i]) begin
      if (t >= drop_start[i] && t < drop_end[i]) gain = gain * (1.0 - drop_depth[i]);
    end
    return gain;
  endfunction

  function real asperity(real t);
    real sum = 0.0;
    foreach (ta_start[i]) begin
      if (t >= ta_start[i] && t < ta_start[i] + 2.0) sum += ta_height[i] * (t - ta_start[i]) / 2.0;
      else if (t >= ta_start[i] + 2.0)
        sum += ta_height[i] * $exp(-(t - ta_start[i] - 2.0) / ta_decay[i]);
    end
    return sum;
  endfunction

  // ADC code of the sample taken in the track's slot of frame n
  function int adc(int frame);
    real t, v, gain, x;
    real amplitude_error = 10.0 ** (gain_error_db / 20.0);
    int  code;
    while (pend_frame.size() > 0 && pend_frame[0] <= frame) begin
      vga_code = pend_vga.pop_front();
      ofs_code = pend_ofs.pop_front();
      void'(pend_frame.pop_front());
    end
    t = real'(frame);
    v = 0.0;
    if (anchored && frame >= anchor + QuietFrames) begin
      v = readback(t) * dropout_gain(t) * amplitude_error;
      // A head with no signal (amp 0, the noise role) has no asymmetry
      // either, and the term would be 0/0 there.
      if (amp != 0.0) v = v + asym * v * v / amp;
      if (noise != 0.0) v = v + noise * noise_rng.gauss_at(longint'(frame - anchor));
    end
    v = v + dc + asperity(t);
    if (wander_amp != 0.0) v = v + wander_amp * $sin(TwoPi * t / wander_period);
    gain = 10.0 ** (vga_db_per_code * real'(vga_code - vga_unity) / 20.0);
    x = gain * v + real'(ofs_sign * ofs_code);
    code = (x >= 0.0) ? int'($floor(x + 0.5)) : -int'($floor(-x + 0.5));
    if (code > 127) code = 127;
    if (code < -128) code = -128;
    foreach (clip_frame[i]) if (clip_frame[i] == frame) code = clip_code[i];
    last_code = code;
    return code;
  endfunction
endclass

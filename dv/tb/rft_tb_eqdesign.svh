// Least-squares equalizer and target for a known channel pulse. The
// equalizer is the stimulus's own setting, in place of the LMS loop that is
// not built, and it is designed from the channel model alone.

class rft_tb_eqdesign;
  localparam int Span = 12;
  localparam int MaxTaps = 14;
  localparam int Unknowns = MaxTaps + 2;
  localparam int Phases = 8;

  // results
  int  coef      [MaxTaps];
  int  target    [      3];
  int  delay;
  real residual;

  // tap rows and their normal equations, averaged over the phases
  real mean_g    [      ]  [];
  real tap_normal[MaxTaps] [MaxTaps];

  // pulses[m][j + Span] is the sample of strobe k for a lone +1 bit at cell
  // k - j, as the interpolator gives it at the m-th phase. The normal
  // equations and the residual are averaged over the phases, so the design
  // is the least-squares one for the interpolated samples, as an LMS loop
  // would find it, and not the one for exact samples.
  // With cursor at 0 or above, only designs whose largest tap is the cursor
  // tap are taken, as the LMS loop needs when it holds that tap fixed.
  function void solve_for(real pulses[][], int taps, int main_amplitude, real regularization,
                          int cursor = -1);
    int  rows = 2 * Span + taps;
    real best = 1.0e30;
    real normal   [Unknowns] [Unknowns+1];
    real solution [Unknowns];
    int  n = taps + 2;
    average_rows(pulses, taps);

    for (int d = 0; d <= rows - 3; d++) begin
      int trial_coef[MaxTaps];
      int trial_target[3];
      real err;

      // target columns: -1 in rows d + 1 and d + 2, and a ridge on the taps
      for (int a = 0; a < n; a++) for (int b = 0; b <= n; b++) normal[a][b] = 0.0;
      for (int a = 0; a < taps; a++) begin
        for (int b = 0; b < taps; b++) begin
          normal[a][b] = tap_normal[a][b] + ((a == b) ? regularization : 0.0);
        end
        normal[a][taps] = (d + 1 < rows) ? -mean_g[d+1][a] : 0.0;
        normal[a][taps+1] = (d + 2 < rows) ? -mean_g[d+2][a] : 0.0;
        normal[taps][a] = normal[a][taps];
        normal[taps+1][a] = normal[a][taps+1];
        normal[a][n] = mean_g[d][a] * real'(main_amplitude);
      end
      normal[taps][taps] = (d + 1 < rows) ? 1.0 : 0.0;
      normal[taps+1][taps+1] = (d + 2 < rows) ? 1.0 : 0.0;
      if (!gauss_jordan(normal, n, solution)) continue;

      for (int i = 0; i < MaxTaps; i++) begin
        trial_coef[i] = (i < taps) ? clamp(round(solution[i] * 256.0), -512, 511) : 0;
      end
      trial_target[0] = main_amplitude;
      trial_target[1] = clamp(round(solution[taps]), -128, 127);
      trial_target[2] = clamp(round(solution[taps+1]), -128, 127);
      if (!cursor_holds(trial_coef, taps, cursor)) continue;
      err = design_error(pulses, taps, trial_coef, trial_target, d);
      if (err < best) begin
        best   = err;
        coef   = trial_coef;
        target = trial_target;
        delay  = d - Span;
      end
    end
    residual = best;
  endfunction

  // The equalizer alone, for a target that is given, so that a test can use
  // one target at every rate
  function void solve_for_target(real pulses[][], int taps, int given[3], real regularization,
                                 int cursor = -1);
    int  rows = 2 * Span + taps;
    real best = 1.0e30;
    real normal   [Unknowns] [Unknowns+1];
    real solution [Unknowns];
    average_rows(pulses, taps);

    for (int d = 0; d <= rows - 3; d++) begin
      int  trial_coef[MaxTaps];
      real err;
      for (int a = 0; a < taps; a++) begin
        for (int b = 0; b < taps; b++) begin
          normal[a][b] = tap_normal[a][b] + ((a == b) ? regularization : 0.0);
        end
        normal[a][taps] = 0.0;
        for (int j = 0; j < 3; j++)
        if (d + j < rows) normal[a][taps] += mean_g[d+j][a] * real'(given[j]);
      end
      if (!gauss_jordan(normal, taps, solution)) continue;

      for (int i = 0; i < MaxTaps; i++) begin
        trial_coef[i] = (i < taps) ? clamp(round(solution[i] * 256.0), -512, 511) : 0;
      end
      if (!cursor_holds(trial_coef, taps, cursor)) continue;
      err = design_error(pulses, taps, trial_coef, given, d);
      if (err < best) begin
        best   = err;
        coef   = trial_coef;
        target = given;
        delay  = d - Span;
      end
    end
    residual = best;
  endfunction

  function void average_rows(real pulses[][], int taps);
    int rows = 2 * Span + taps;
    int phases = pulses.size();
    mean_g = new[rows];
    foreach (mean_g[r]) begin
      mean_g[r] = new[taps];
      for (int i = 0; i < taps; i++) mean_g[r][i] = 0.0;
    end
    for (int a = 0; a < taps; a++) for (int b = 0; b < taps; b++) tap_normal[a][b] = 0.0;
    for (int m = 0; m < phases; m++) begin
      real g[][];
      g = new[rows];
      for (int r = 0; r < rows; r++) begin
        g[r] = new[taps];
        for (int i = 0; i < taps; i++) begin
          g[r][i] = (r - i >= 0 && r - i <= 2 * Span) ? pulses[m][r-i] : 0.0;
          mean_g[r][i] += g[r][i] / real'(phases);
        end
      end
      for (int a = 0; a < taps; a++) begin
        for (int b = 0; b < taps; b++) begin
          real sum = 0.0;
          for (int r = 0; r < rows; r++) sum += g[r][a] * g[r][b];
          tap_normal[a][b] += sum / real'(phases);
        end
      end
    end
  endfunction

  function bit cursor_holds(int trial_coef[MaxTaps], int taps, int cursor);
    int largest = 0;
    if (cursor < 0) return 1'b1;
    for (int i = 1; i < taps; i++) begin
      if (magnitude(real'(trial_coef[i])) > magnitude(real'(trial_coef[largest]))) largest = i;
    end
    return largest == cursor;
  endfunction

  // mean residual of a quantized design
  function real design_error(real pulses[][], int taps, int trial_coef[MaxTaps],
                             int trial_target[3], int d);
    int  rows = 2 * Span + taps;
    int  phases = pulses.size();
    real err = 0.0;
    for (int m = 0; m < phases; m++) begin
      for (int r = 0; r < rows; r++) begin
        real sum = 0.0;
        for (int i = 0; i < taps; i++) begin
          if (r - i >= 0 && r - i <= 2 * Span) sum += pulses[m][r-i] * real'(trial_coef[i]) / 256.0;
        end
        if (r >= d && r <= d + 2) sum -= real'(trial_target[r-d]);
        err += magnitude(sum) / real'(phases);
      end
    end
    return err;
  endfunction

  static function int round(real value);
    return (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  static function real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  static function int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // Gauss-Jordan with partial pivoting on an augmented n x (n + 1) system
  static function bit gauss_jordan(ref real m[Unknowns][Unknowns+1], input int n,
                                   ref real x[Unknowns]);
    for (int c = 0; c < n; c++) begin
      int  pivot = c;
      real scale;
      for (int r = c + 1; r < n; r++) if (magnitude(m[r][c]) > magnitude(m[pivot][c])) pivot = r;
      if (magnitude(m[pivot][c]) < 1.0e-12) return 0;
      if (pivot != c) begin
        for (int k = 0; k <= n; k++) begin
          real swap = m[c][k];
          m[c][k] = m[pivot][k];
          m[pivot][k] = swap;
        end
      end
      for (int r = 0; r < n; r++) begin
        if (r == c) continue;
        scale = m[r][c] / m[c][c];
        for (int k = c; k <= n; k++) m[r][k] -= scale * m[c][k];
      end
    end
    for (int r = 0; r < n; r++) x[r] = m[r][n] / m[r][r];
    return 1;
  endfunction
endclass

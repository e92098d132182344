// Least-squares equalizer and target for a known channel pulse. The
// equalizer is the stimulus's own setting, in place of the LMS loop that is
// not built, and it is designed from the channel model alone.

class rft_tb_eqdesign;
  localparam int Span = 12;
  localparam int MaxTaps = 14;
  localparam int Unknowns = MaxTaps + 2;

  // results
  int  coef   [MaxTaps];
  int  target [3];
  int  delay;
  real residual;

  // pulse[j + Span] is the sample of strobe k for a lone +1 bit at cell k - j
  function void solve_for(real pulse[], int taps, int main_amplitude, real regularization);
    int  rows = 2 * Span + taps;
    real best = 1.0e30;
    real g                      []         [];
    real normal                 [Unknowns] [Unknowns+1];
    real solution               [Unknowns];
    int  n = taps + 2;
    g = new[rows];
    foreach (g[r]) g[r] = new[n];

    for (int d = 0; d <= rows - 3; d++) begin
      int trial_coef[MaxTaps];
      int trial_target[3];
      real err;

      // rows: combined response at offset r, minus the target
      for (int r = 0; r < rows; r++) begin
        for (int u = 0; u < n; u++) g[r][u] = 0.0;
        for (int i = 0; i < taps; i++) begin
          if (r - i >= 0 && r - i <= 2 * Span) g[r][i] = pulse[r-i];
        end
      end
      if (d + 1 < rows) g[d+1][taps] = -1.0;
      if (d + 2 < rows) g[d+2][taps+1] = -1.0;

      // normal equations with a small ridge on the taps
      for (int a = 0; a < n; a++) begin
        for (int b = 0; b < n; b++) begin
          real sum = 0.0;
          for (int r = 0; r < rows; r++) sum += g[r][a] * g[r][b];
          normal[a][b] = sum + ((a == b && a < taps) ? regularization : 0.0);
        end
        normal[a][n] = g[d][a] * real'(main_amplitude);
      end
      if (!gauss_jordan(normal, n, solution)) continue;

      for (int i = 0; i < taps; i++) trial_coef[i] = clamp(round(solution[i] * 256.0), -512, 511);
      trial_target[0] = main_amplitude;
      trial_target[1] = clamp(round(solution[taps]), -128, 127);
      trial_target[2] = clamp(round(solution[taps+1]), -128, 127);

      // residual of the quantized design
      err = 0.0;
      for (int r = 0; r < rows; r++) begin
        real sum = 0.0;
        for (int i = 0; i < taps; i++) begin
          if (r - i >= 0 && r - i <= 2 * Span) sum += pulse[r-i] * real'(trial_coef[i]) / 256.0;
        end
        if (r >= d && r <= d + 2) sum -= real'(trial_target[r-d]);
        err += (sum < 0.0) ? -sum : sum;
      end
      if (err < best) begin
        best = err;
        for (int i = 0; i < MaxTaps; i++) coef[i] = (i < taps) ? trial_coef[i] : 0;
        target = trial_target;
        delay  = d - Span;
      end
    end
    residual = best;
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

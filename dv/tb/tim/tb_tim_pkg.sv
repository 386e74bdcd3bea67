// Reference model and stimulus for the timing recovery testbench.
package tb_tim_pkg;
  import rdm_pkg::*;

  // RANDOM NUMBERS
  // The testbench draws from its own generator, so both simulators see the same stimulus.
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'd1;
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'd2685821657736338717;
    endfunction

    function int range(int low, int high);
      return low + int'(next() % 64'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function real gauss();
      real first;
      real second;
      first  = uniform();
      second = uniform();
      if (first < 1.0e-300) first = 1.0e-300;
      return $sqrt(-2.0 * $ln(first)) * $cos(6.283185307179586 * second);
    endfunction
  endclass

  // EXPECTED OUTPUT ITEM
  typedef struct {
    item_hdr_t hdr;
    longint    xm_i;
    longint    xm_q;
    longint    xp_i;
    longint    xp_q;
    bit        present;
    int        level;
    bit        track;
  } tb_sym_t;

  // BURST STATES OF ONE CONFIGURATION
  class tb_plan;
    bit state[$];

    function new(tb_rng rng, int symbols);
      bit inside_burst;
      inside_burst = 1'b0;
      while (state.size() < symbols) begin
        int run;
        run = inside_burst ? rng.range(30, 400) : rng.range(6, 60);
        repeat (run) state.push_back(inside_burst);
        inside_burst = !inside_burst;
      end
    endfunction

    function bit at(int index);
      return (index < state.size()) ? state[index] : 1'b0;
    endfunction
  endclass

  // REFERENCE OF ONE CHANNEL
  // Written from the specification with the absolute symbol position, in 64-bit arithmetic.
  class tb_tim_ref;
    int     acq_step;
    int     n_track;
    int     n_max;
    int     fade_step;
    tb_plan plan;

    longint xi                  [$];
    longint xq                  [$];
    longint w_re;
    longint w_im;
    longint pwr;
    longint pos;
    longint votes;
    longint n_size;
    longint fade_count;
    int     n;
    int     j;
    bit     mode_track;
    bit     last_symbol_present;
    bit     prev_present;

    // statistics
    static int emitted;
    static int tracked;
    static int grown;
    static int shrunk;
    static int stepped;
    static int quiet;
    static int cleared;
    static int capped;

    static longint cos_table    [32];
    static longint sin_table    [32];
    static bit     tables_ready;

    function new();
      if (!tables_ready) begin
        for (int t = 0; t < 32; t++) begin
          cos_table[t] = longint'($floor(4096.0 * $cos(6.283185307179586 * t / 32.0) + 0.5));
          sin_table[t] = longint'($floor(4096.0 * $sin(6.283185307179586 * t / 32.0) + 0.5));
        end
        tables_ready = 1'b1;
      end
    endfunction

    function void restart(logic [31:0] timing, tb_plan burst_plan);
      acq_step  = int'(timing[2:0]);
      n_track   = int'(timing[15:8]);
      n_max     = int'(timing[25:16]);
      fade_step = int'(timing[31:26]);
      plan      = burst_plan;
      xi.delete();
      xq.delete();
      w_re                = 0;
      w_im                = 0;
      pwr                 = 0;
      pos                 = 32;
      votes               = 0;
      n_size              = n_track;
      fade_count          = 0;
      n                   = 0;
      j                   = 0;
      mode_track          = 1'b0;
      last_symbol_present = 1'b0;
      prev_present        = 1'b0;
    endfunction

    // Expanded Lagrange polynomial, the same integer as the Horner form
    static function longint farrow(longint a, longint b, longint c, longint d, longint mu);
      longint c1;
      longint c2;
      longint c3;
      longint total;
      c1    = -2 * a - 3 * b + 6 * c - d;
      c2    = 3 * a - 6 * b + 3 * c;
      c3    = -a + 3 * b - 3 * c + d;
      total = 3072 * b + 64 * mu * c1 + 8 * mu * mu * c2 + mu * mu * mu * c3;
      return (total + 1024) >>> 11;
    endfunction

    static function longint magnitude(longint value);
      return (value < 0) ? -value : value;
    endfunction

    // One 4-sps sample; returns 1 with the symbol when the sample completes one.
    function bit step(int sample_i, int sample_q, bit present, int level, item_hdr_t hdr,
                      output tb_sym_t sym);
      longint square;
      longint rot_re;
      longint rot_im;
      longint k;
      longint mu;
      longint tau;
      longint phase_error;
      longint delta;
      int     vote;

      xi.push_back(sample_i);
      xq.push_back(sample_q);
      square = (longint'(sample_i) * sample_i + longint'(sample_q) * sample_q) >>> 2;

      // timing wave
      if (present) begin
        if (!mode_track && !prev_present) begin
          w_re = 0;
          w_im = 0;
          pwr  = 0;
          cleared++;
        end
        case (n % 4)
          0: begin
            rot_re = square;
            rot_im = 0;
          end
          1: begin
            rot_re = 0;
            rot_im = -square;
          end
          2: begin
            rot_re = -square;
            rot_im = 0;
          end
          default: begin
            rot_re = 0;
            rot_im = square;
          end
        endcase
        w_re += (rot_re - w_re) >>> 5;
        w_im += (rot_im - w_im) >>> 5;
        pwr += (square - pwr) >>> 5;
      end
      prev_present = present;

      if (n != pos / 8 + 3) begin
        n++;
        return 1'b0;
      end

      // symbol
      mode_track  = (j >= F_DELAY) && plan.at(j - F_DELAY);
      k           = pos / 8 - 1;
      mu          = pos % 8;
      sym.hdr     = hdr;
      sym.xm_i    = farrow(xi[k-1], xi[k], xi[k+1], xi[k+2], mu);
      sym.xm_q    = farrow(xq[k-1], xq[k], xq[k+1], xq[k+2], mu);
      sym.xp_i    = farrow(xi[k+1], xi[k+2], xi[k+3], xi[k+4], mu);
      sym.xp_q    = farrow(xq[k+1], xq[k+2], xq[k+3], xq[k+4], mu);
      sym.present = present;
      sym.level   = level;
      sym.track   = mode_track;

      // phase detector
      tau         = pos % 32;
      phase_error = w_im * cos_table[tau] + w_re * sin_table[tau];
      if (magnitude(w_re) + magnitude(w_im) < (pwr >>> 3) || phase_error == 0) begin
        vote = 0;
        quiet++;
      end else begin
        vote = (phase_error < 0) ? 1 : -1;
      end

      // loop
      if (!mode_track) begin
        delta      = vote * acq_step;
        votes      = 0;
        n_size     = n_track;
        fade_count = 0;
      end else begin
        tracked++;
        votes += vote;
        delta = 0;
        if (votes >= n_size) begin
          delta = 1;
          votes = 0;
          stepped++;
        end else if (votes <= -n_size) begin
          delta = -1;
          votes = 0;
          stepped++;
        end
        if (present != last_symbol_present) fade_count = 0;
        if (!present || n_size > n_track) begin
          fade_count++;
          if (fade_count >= fade_step) begin
            fade_count = 0;
            if (!present) begin
              n_size = (2 * n_size > n_max) ? n_max : 2 * n_size;
              if (n_size == n_max) capped++;
              grown++;
            end else begin
              n_size = ((n_size >> 1) < n_track) ? n_track : (n_size >> 1);
              shrunk++;
            end
          end
        end
      end
      last_symbol_present = present;
      pos += 32 + delta;
      j++;
      n++;
      emitted++;
      return 1'b1;
    endfunction
  endclass

  // STIMULUS OF ONE CHANNEL
  class tb_signal;
    localparam int KIND_RRC = 0;
    localparam int KIND_RANDOM = 1;
    localparam int KIND_EXTREME = 2;

    tb_rng rng;
    int    kind;
    real   amplitude;
    real   noise;
    real   offset;
    real   sym_re[$];
    real   sym_im[$];
    int    phase;
    int    prefix;
    int    first_symbol;
    int    n;
    bit    on;
    bit    fading;
    int    segment;
    int    fade_left;
    bit    present;

    function new(tb_rng parent, int signal_kind);
      rng          = new(parent.next());
      kind         = signal_kind;
      amplitude    = 2000.0 + 18000.0 * rng.uniform();
      noise        = amplitude * (0.01 + 0.1 * rng.uniform());
      offset       = 4.0 * rng.uniform();
      n            = 0;
      on           = 1'b0;
      fading       = 1'b0;
      segment      = rng.range(4, 40);
      fade_left    = 0;
      present      = 1'b0;
      phase        = 0;
      prefix       = 32;
      first_symbol = 0;
    endfunction

    static function real rrc(real t);
      if (t < 1.0e-9 && t > -1.0e-9) return 4.0 / 3.141592653589793;
      if ((t - 0.25) < 1.0e-9 && (t - 0.25) > -1.0e-9) return 1.0;
      if ((t + 0.25) < 1.0e-9 && (t + 0.25) > -1.0e-9) return 1.0;
      return 4.0 * $cos(6.283185307179586 * t) / (3.141592653589793 * (1.0 - 16.0 * t * t));
    endfunction

    static function int quantize(real value);
      real rounded;
      rounded = $floor(value + 0.5);
      if (rounded > 32767.0) return 32767;
      if (rounded < -32768.0) return -32768;
      return int'(rounded);
    endfunction

    function void extend(int last);
      while (sym_re.size() <= last) begin
        int m;
        m = (sym_re.size() - first_symbol < prefix) ? 4 : rng.range(0, 7);
        phase = (phase + m) % 8;
        sym_re.push_back($cos(0.7853981633974483 * phase));
        sym_im.push_back($sin(0.7853981633974483 * phase));
      end
    endfunction

    // Next 4-sps sample and its present flag
    function void next(output int sample_i, output int sample_q, output bit sample_present);
      real sum_re;
      real sum_im;
      real time_sym;
      real gain;
      int  centre;

      unique case (kind)
        KIND_RANDOM: begin
          sample_i = rng.range(-32768, 32767);
          sample_q = rng.range(-32768, 32767);
          if (rng.chance(3)) present = !present;
          sample_present = present;
        end
        KIND_EXTREME: begin
          int choices[5] = '{-32768, 32767, 0, -1, 1};
          sample_i = choices[rng.range(0, 4)];
          sample_q = choices[rng.range(0, 4)];
          if (rng.chance(5)) present = !present;
          sample_present = present;
        end
        default: begin
          // burst envelope with fades inside bursts
          if (segment == 0) begin
            on      = !on;
            segment = on ? rng.range(200, 900) : rng.range(20, 200);
            if (on) begin
              first_symbol = sym_re.size();
              prefix       = rng.range(16, 48);
            end
          end
          segment--;
          if (on && !fading && fade_left == 0 && rng.chance(1)) begin
            fading    = 1'b1;
            fade_left = rng.range(20, 300);
          end
          if (fading) begin
            fade_left--;
            if (fade_left == 0) fading = 1'b0;
          end
          gain     = on ? (fading ? 0.03 : 1.0) : 0.0;
          time_sym = n / 4.0 + offset;
          centre   = int'($floor(time_sym));
          extend(centre + 5);
          sum_re = 0.0;
          sum_im = 0.0;
          for (int index = centre - 4; index <= centre + 5; index++) begin
            if (index >= 0) begin
              sum_re += sym_re[index] * rrc(time_sym - index);
              sum_im += sym_im[index] * rrc(time_sym - index);
            end
          end
          sample_i       = quantize(gain * amplitude * sum_re + noise * rng.gauss());
          sample_q       = quantize(gain * amplitude * sum_im + noise * rng.gauss());
          sample_present = on && !fading;
        end
      endcase
      n++;
    endfunction
  endclass

endpackage

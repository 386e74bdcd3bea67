// Behavioural reference of the burst framer rules, one object per channel.
package tb_frm_pkg;

  // RANDOM NUMBERS
  // A local generator gives the same stimulus in every simulator for a seed.
  class rng_t;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // uniform in lo..hi
    function int range(int lo, int hi);
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    // true with probability percent/100
    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // FRAMER FIELDS OF A SHADOW SET
  class frm_set;
    int rows            = 8;
    int cols            = 4;
    int max_blocks      = 2;
    int sync_len        = 16;
    int sync_thr        = 10;
    int post_len        = 12;
    int post_thr        = 10;
    int post_win        = 2;
    int fade_limit      = 20;
    int sync      [32];
    int post      [32];

    function void random_patterns(rng_t rng);
      foreach (sync[i]) sync[i] = rng.range(0, 3);
      foreach (post[i]) post[i] = rng.range(0, 3);
    endfunction

    function frm_set copy();
      frm_set other = new();
      other.rows       = rows;
      other.cols       = cols;
      other.max_blocks = max_blocks;
      other.sync_len   = sync_len;
      other.sync_thr   = sync_thr;
      other.post_len   = post_len;
      other.post_thr   = post_thr;
      other.post_win   = post_win;
      other.fade_limit = fade_limit;
      other.sync       = sync;
      other.post       = post;
      return other;
    endfunction

    function bit [31:0] pack(int symbols[32], int first);
      bit [31:0] word = '0;
      for (int i = 0; i < 16; i++) word[2*i+:2] = 2'(symbols[first+i]);
      return word;
    endfunction

    // Shadow word by index, as the host would write it
    function bit [31:0] word(int index);
      case (index)
        5: return 32'(rows) | (32'(cols) << 8) | (32'(max_blocks) << 16);
        6: return 32'(sync_len) | (32'(sync_thr) << 8);
        7:
        return 32'(post_len) | (32'(post_thr) << 8) | (32'(post_win) << 16) | (32'(fade_limit) << 20);
        8: return pack(sync, 0);
        9: return pack(sync, 16);
        10: return pack(post, 0);
        11: return pack(post, 16);
        default: return 32'hdead_0000 | 32'(index);
      endcase
    endfunction
  endclass

  // EXPECTED RESULTS
  typedef enum int {
    EXP_OPEN,
    EXP_BLOCK,
    EXP_CLOSE,
    EXP_APPLY
  } exp_kind_e;

  localparam int CAUSE_NORMAL = 0;
  localparam int CAUSE_NO_POSTAMBLE = 1;
  localparam int CAUSE_LOST = 2;
  localparam int CAUSE_TRUNCATED = 3;

  class exp_job;
    exp_kind_e kind;
    int        stamp;
    int        half;
    int        rows;
    int        cols;
    int        cause;
    bit        flush;
    int        cells [];  // deinterleaver words in row order

    function string show();
      return $sformatf(
          "%s stamp %0d half %0d %0dx%0d cause %0d flush %0d",
          kind.name(),
          stamp,
          half,
          rows,
          cols,
          cause,
          flush
      );
    endfunction
  endclass

  typedef struct {
    bit epoch;
    int consumed;
    int history;
  } fb_snap_t;

  // ONE CHANNEL
  class frm_ref;
    frm_set cfg;
    int hist_i[$];  // oldest first, 32 entries
    int fill;  // symbols since the restart, saturating at 32
    int searched;  // symbols since the restart or the last close
    int hist_q[$];
    bit payload;
    bit parked;
    bit armed;
    int half;
    int blocks;
    int index;
    int fade_run;
    int cells[2][256];  // by row * cols + col
    bit commit;
    int commit_stamp;
    bit epoch;
    int consumed;
    int history;
    exp_job jobs[$];
    int parks[$];
    fb_snap_t snaps[$];
    int onsets;
    int causes[4];
    int opens;

    function new(frm_set start);
      cfg  = start.copy();
      half = 0;
      restart();
    endfunction

    function void restart();
      fill = 0;
      searched = 0;
      hist_i.delete();
      hist_q.delete();
      for (int i = 0; i < 32; i++) begin
        hist_i.push_back(0);
        hist_q.push_back(0);
      end
      payload  = 0;
      parked   = 0;
      armed    = 0;
      blocks   = 0;
      index    = 0;
      fade_run = 0;
      commit   = 0;
      consumed = 0;
      history  = 0;
    endfunction

    function void snap();
      fb_snap_t s;
      s.epoch    = epoch;
      s.consumed = consumed;
      s.history  = history;
      snaps.push_back(s);
    endfunction

    // Correlation of a pattern that ends with the newest symbol
    function bit detected(int pattern[32], int length, int threshold);
      int c = 0;
      int a = 0;
      for (int i = 0; i < length; i++) begin
        int si = hist_i[32-length+i];
        int sq = hist_q[32-length+i];
        case (pattern[i])
          0: c += si;
          1: c += sq;
          2: c -= si;
          default: c -= sq;
        endcase
        a += (si < 0 ? -si : si) + (sq < 0 ? -sq : sq);
      end
      return c > 0 && 16 * c >= threshold * a && a >= 8 * length && fill >= length;
    endfunction

    function void push_job(exp_kind_e kind, int stamp, int cause = 0);
      exp_job job = new();
      job.kind  = kind;
      job.stamp = stamp;
      job.cause = cause;
      job.half  = half;
      job.rows  = cfg.rows;
      job.cols  = cfg.cols;
      if (kind == EXP_BLOCK) begin
        job.cells = new[cfg.rows * cfg.cols];
        foreach (job.cells[t]) job.cells[t] = cells[half][t];
      end
      if (kind == EXP_CLOSE) causes[cause]++;
      if (kind == EXP_OPEN) opens++;
      jobs.push_back(job);
    endfunction

    function void close(int cause, int stamp);
      push_job(EXP_CLOSE, stamp, cause);
      payload  = 0;
      searched = 0;
    endfunction

    function void step(int si, int sq, bit present, int stamp);
      void'(hist_i.pop_front());
      void'(hist_q.pop_front());
      hist_i.push_back(si);
      hist_q.push_back(sq);
      if (fill < 32) fill++;

      if (commit && ((stamp - commit_stamp) & 16'hffff) < 16'h8000) armed = 1;

      if (!payload) begin
        searched++;
        if (parked) begin
        end else if (armed && !present) begin
          parked = 1;
          parks.push_back(stamp);
        end else if (present && searched >= cfg.sync_len && detected(
                cfg.sync, cfg.sync_len, cfg.sync_thr
            )) begin
          push_job(EXP_OPEN, stamp);
          payload  = 1;
          blocks   = 0;
          index    = 0;
          fade_run = 0;
        end
      end else begin
        step_payload(si, sq, present, stamp);
      end

      consumed = (consumed + 1) % 256;
      history  = ((history << 1) | int'(payload)) & 8'hff;
      snap();
    endfunction

    function void step_payload(int si, int sq, bit present, int stamp);
      int last = cfg.post_len - 1 + cfg.post_win;

      if (present) begin
        fade_run = 0;
      end else begin
        if (fade_run == 0) onsets++;
        fade_run++;
      end
      if (fade_run > cfg.fade_limit) begin
        close(CAUSE_LOST, stamp);
        return;
      end

      if (blocks >= 1 && index >= cfg.post_len - 1 && index <= last && detected(
              cfg.post, cfg.post_len, cfg.post_thr
          )) begin
        close(CAUSE_NORMAL, stamp);
        return;
      end
      if (blocks == cfg.max_blocks && index == last) begin
        close(CAUSE_NO_POSTAMBLE, stamp);
        return;
      end

      cells[half][(index % cfg.rows) * cfg.cols + index / cfg.rows] =
          (int'(!present) << 15) | ((si & 8'h7f) << 8) | ((sq & 8'h7f) << 1);
      if (index == cfg.rows * cfg.cols - 1) begin
        push_job(EXP_BLOCK, stamp);
        half ^= 1;
        blocks++;
        index = 0;
      end else begin
        index++;
      end
    endfunction

    function void apply(int stamp, bit flush, frm_set next);
      exp_job job;
      if (payload) close(CAUSE_TRUNCATED, stamp);
      job       = new();
      job.kind  = EXP_APPLY;
      job.stamp = stamp;
      job.flush = flush;
      jobs.push_back(job);
      cfg   = next.copy();
      epoch = !epoch;
      restart();
      snap();
    endfunction
  endclass

endpackage

// Behavioural channelizer written from the specification, one channel at a time.
package tb_chan_ref_pkg;

  localparam int MAX_CH = 48;
  localparam int TAPS = 256;  // bank size and delay-line length
  localparam int BANKS = 8;
  localparam longint CIC_MASK = (longint'(1) << 30) - 1;

  typedef struct {
    int stamp;
    int i;
    int q;
  } triple_t;

  typedef struct {
    bit apply;
    bit flush;
    int stamp;
    int i;
    int q;
  } item_t;

  typedef struct {
    int sample;
    int         ch;
    bit         en;
    int         rate;
    int         bank;
    bit [31:0]  freq;
    bit         flush;
  } event_t;

  function automatic int decimation(int rate);
    case (rate)
      0:       return 8;
      1:       return 4;
      default: return 2;
    endcase
  endfunction

  function automatic int taps_of(int rate);
    return 32 * decimation(rate);
  endfunction

  function automatic int units_of(int rate);
    case (rate)
      0:       return 1;
      1:       return 2;
      default: return 4;
    endcase
  endfunction

  function automatic longint atan_step(int index);
    longint table_value[16] = '{
        524288,
        309505,
        163534,
        83012,
        41667,
        20854,
        10430,
        5215,
        2608,
        1304,
        652,
        326,
        163,
        81,
        41,
        20
    };
    return table_value[index];
  endfunction

  function automatic void mixer(input int in_i, input int in_q, input bit [31:0] phase,
                                output int out_i, output int out_q);
    int     theta;
    longint x;
    longint y;
    longint z;
    longint dx;
    longint dy;
    theta = int'(phase >> 14);
    case (theta >> 16)
      0: begin
        x = in_i;
        y = in_q;
      end
      1: begin
        x = in_q;
        y = -in_i;
      end
      2: begin
        x = -in_i;
        y = -in_q;
      end
      default: begin
        x = -in_q;
        y = in_i;
      end
    endcase
    x = 4 * x;
    y = 4 * y;
    z = -16 * longint'(theta & 'hFFFF);
    for (int step = 0; step < 16; step++) begin
      dx = y >>> step;
      dy = x >>> step;
      if (z >= 0) begin
        x = x - dx;
        y = y + dy;
        z = z - atan_step(step);
      end else begin
        x = x + dx;
        y = y - dy;
        z = z + atan_step(step);
      end
    end
    out_i = int'((x + 2) >>> 2);
    out_q = int'((y + 2) >>> 2);
  endfunction

  function automatic longint wrap30(longint value);
    value = value & CIC_MASK;
    return (value >= (longint'(1) << 29)) ? value - (longint'(1) << 30) : value;
  endfunction

  function automatic int saturate16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  class chan_ref;
    int coef[BANKS][TAPS];
    bit en[MAX_CH];
    int rate[MAX_CH];
    int bank[MAX_CH];
    bit [31:0] phase[MAX_CH];
    bit [31:0] freq[MAX_CH];
    longint integ[MAX_CH][2][4];
    longint delay[MAX_CH][2][4];
    int count[MAX_CH];
    int cic_count[MAX_CH];
    int line[MAX_CH][2][TAPS];
    longint peak_acc;  // largest accumulator magnitude since the last reset

    item_t   out_exp[MAX_CH][$];
    triple_t mix_exp[MAX_CH][$];
    triple_t cic_exp[MAX_CH][$];

    function void reset();
      peak_acc = 0;
      for (int ch = 0; ch < MAX_CH; ch++) begin
        en[ch] = 1'b0;
        out_exp[ch].delete();
        mix_exp[ch].delete();
        cic_exp[ch].delete();
      end
    endfunction

    function int pending();
      int total = 0;
      for (int ch = 0; ch < MAX_CH; ch++) begin
        total += out_exp[ch].size() + mix_exp[ch].size() + cic_exp[ch].size();
      end
      return total;
    endfunction

    // One slot of input sample n for channel ch; ev is the injection if inject is set.
    function void slot(int n, int in_i, int in_q, int ch, bit inject, event_t ev);
      int     mix_i;
      int     mix_q;
      longint stage_in [2];
      longint comb     [2];
      longint previous;
      int     cic      [2];
      int     j;
      int     d;
      longint acc      [2];
      int     stamp;
      stamp = n & 'hFFFF;

      if (en[ch]) begin
        mixer(in_i, in_q, phase[ch], mix_i, mix_q);
        mix_exp[ch].push_back('{stamp, mix_i, mix_q});
        phase[ch]   = phase[ch] + freq[ch];
        stage_in[0] = mix_i;
        stage_in[1] = mix_q;
        for (int rail = 0; rail < 2; rail++) begin
          for (int s = 0; s < 4; s++) begin
            integ[ch][rail][s] = (integ[ch][rail][s] + stage_in[rail]) & CIC_MASK;
            stage_in[rail]     = integ[ch][rail][s];
          end
        end
        if (count[ch] % 8 == 7) begin
          for (int rail = 0; rail < 2; rail++) begin
            comb[rail] = integ[ch][rail][3];
            for (int s = 0; s < 4; s++) begin
              previous           = delay[ch][rail][s];
              delay[ch][rail][s] = comb[rail];
              comb[rail]         = (comb[rail] - previous) & CIC_MASK;
            end
            cic[rail] = int'((wrap30(comb[rail]) + 8192) >>> 14);
          end
          cic_exp[ch].push_back('{stamp, cic[0], cic[1]});
          j                   = cic_count[ch];
          line[ch][0][j%TAPS] = cic[0];
          line[ch][1][j%TAPS] = cic[1];
          cic_count[ch]++;
          d = decimation(rate[ch]);
          if (j % d == d - 1) begin
            for (int rail = 0; rail < 2; rail++) begin
              acc[rail] = 0;
              for (int t = 0; t < taps_of(rate[ch]) && t <= j; t++) begin
                acc[rail] += longint'(coef[bank[ch]][t]) * longint'(line[ch][rail][(j-t)%TAPS]);
              end
              if (acc[rail] > peak_acc) peak_acc = acc[rail];
              if (-acc[rail] > peak_acc) peak_acc = -acc[rail];
            end
            out_exp[ch].push_back('{1'b0, 1'b0, stamp, saturate16((acc[0] + 65536) >>> 17),
                                  saturate16((acc[1] + 65536) >>> 17)});
          end
        end
        count[ch]++;
      end

      if (inject) begin
        out_exp[ch].push_back('{1'b1, ev.flush, stamp, 0, 0});
        if (!(en[ch] && ev.en)) begin
          phase[ch] = '0;
        end
        freq[ch]      = ev.freq;
        rate[ch]      = ev.rate;
        bank[ch]      = ev.bank;
        en[ch]        = ev.en;
        count[ch]     = 0;
        cic_count[ch] = 0;
        for (int rail = 0; rail < 2; rail++) begin
          for (int s = 0; s < 4; s++) begin
            integ[ch][rail][s] = 0;
            delay[ch][rail][s] = 0;
          end
        end
      end
    endfunction
  endclass

endpackage

// Directed check of the phase detector table and vote gate.
module tb_tim_ped_check (
    output bit done,
    output int errors,
    output int checks
);
  import tb_tim_pkg::*;

  logic               clk = 1'b0;
  logic signed [31:0] w_re;
  logic signed [31:0] w_im;
  logic        [31:0] pwr;
  logic        [ 4:0] tau;
  logic               vote_up;
  logic               vote_down;

  always #5 clk = ~clk;

  rdm_tim_ped u_ped (
      .clk      (clk),
      .enable   (1'b1),
      .w_re     (w_re),
      .w_im     (w_im),
      .pwr      (pwr),
      .tau      (tau),
      .vote_up  (vote_up),
      .vote_down(vote_down)
  );

  tb_rng  rng;
  longint cos_table[32];
  longint sin_table[32];

  task automatic try_vector(longint re, longint im, longint power, int phase, string label);
    longint error_value;
    longint magnitude;
    bit     quiet;
    bit     want_up;
    bit     want_down;

    @(negedge clk);
    w_re = 32'(re);
    w_im = 32'(im);
    pwr  = 32'(power);
    tau  = 5'(phase);
    repeat (3) @(negedge clk);

    error_value = im * cos_table[phase] + re * sin_table[phase];
    magnitude   = ((re < 0) ? -re : re) + ((im < 0) ? -im : im);
    quiet       = magnitude < (power >> 3);
    want_up     = !quiet && error_value < 0;
    want_down   = !quiet && error_value > 0;
    checks++;
    if (vote_up !== want_up || vote_down !== want_down) begin
      $error("phase detector %s: tau %0d W (%0d, %0d) P %0d gave up %b down %b, want %b %b", label,
             phase, re, im, power, vote_up, vote_down, want_up, want_down);
      errors++;
    end
  endtask

  initial begin
    longint scale;
    longint re;
    longint im;
    longint magnitude;

    done   = 1'b0;
    errors = 0;
    checks = 0;
    rng    = new(64'd77);
    for (int t = 0; t < 32; t++) begin
      cos_table[t] = longint'($floor(4096.0 * $cos(6.283185307179586 * t / 32.0) + 0.5));
      sin_table[t] = longint'($floor(4096.0 * $sin(6.283185307179586 * t / 32.0) + 0.5));
    end

    for (int t = 0; t < 32; t++) begin
      // W on the zero line of this phase, then one step either side of it
      scale = longint'(rng.range(1, 100000));
      try_vector(-cos_table[t] * scale, sin_table[t] * scale, 0, t, "zero line");
      try_vector(-cos_table[t] * scale, sin_table[t] * scale + 1, 0, t, "zero line + j");
      try_vector(-cos_table[t] * scale + 1, sin_table[t] * scale, 0, t, "zero line + 1");
      try_vector(-cos_table[t] * scale, sin_table[t] * scale - 1, 0, t, "zero line - j");

      // gate exactly at and just past P >> 3
      re        = longint'(rng.range(-100000000, 100000000));
      im        = longint'(rng.range(-100000000, 100000000));
      magnitude = ((re < 0) ? -re : re) + ((im < 0) ? -im : im);
      try_vector(re, im, 8 * magnitude + rng.range(0, 7), t, "gate equal");
      try_vector(re, im, 8 * magnitude + 8, t, "gate above");

      // extremes of the 32-bit rails
      try_vector(-64'sd2147483648, -64'sd2147483648, 0, t, "extreme");
      try_vector(64'sd2147483647, -64'sd2147483648, 32'hFFFF_FFFF, t, "extreme gated");
    end

    repeat (2000) begin
      re = longint'(int'(rng.next()));
      im = longint'(int'(rng.next()));
      try_vector(re, im, longint'(rng.next() >> 32), rng.range(0, 31), "random");
    end
    done = 1'b1;
  end

endmodule

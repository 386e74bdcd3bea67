// Channelizer at four channels with a free but legal control and a free output.
module rdm_chan_formal #(
    parameter int unsigned NUM_CH = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic [31:0] s_axis_tdata,

    // control choices
    input logic [NUM_CH-1:0] fire,  // injection due for the sample just accepted
    input logic [NUM_CH-1:0] fire_flush,
    input logic [NUM_CH-1:0] pend_en,
    input rdm_pkg::rate_e pend_rate[NUM_CH],
    input logic [2:0] pend_bank[NUM_CH],
    input logic [31:0] pend_freq[NUM_CH],

    input logic out_ready
);

  import rdm_pkg::*;

  // INTERFACES
  rdm_sched_if #(.NUM_CH(NUM_CH)) sched ();
  rdm_coef_if coef ();
  rdm_chan_pwr_if out ();

  assign coef.req   = 1'b0;
  assign coef.write = 1'b0;
  assign coef.bank  = '0;
  assign coef.tap   = '0;
  assign coef.wdata = '0;
  assign out.ready  = out_ready;

  rdm_overflow_if overflow ();

  rdm_chan #(
      .NUM_CH(NUM_CH)
  ) u_chan (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .sched        (sched),
      .coef         (coef),
      .out          (out),
      .overflow     (overflow.chan)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  env_reset :
  assume property (@(posedge clk) rst_n == started);

  // CONTROL
  // Injections become due in the cycle after an accepted sample and clear when their marker
  // issues. A channel's enable changes only with its own marker.
  logic [      31:0] sample_count;
  logic [NUM_CH-1:0] active_en;
  logic [NUM_CH-1:0] inject_due;
  logic [NUM_CH-1:0] inject_flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_count <= '0;
      active_en    <= '0;
      inject_due   <= '0;
      inject_flush <= '0;
    end else begin
      if (sched.sample_valid) begin
        sample_count <= sample_count + 1'b1;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (sched.inject_valid && sched.inject_ch == 6'(ch)) begin
          active_en[ch]    <= pend_en[ch];
          inject_due[ch]   <= 1'b0;
          inject_flush[ch] <= 1'b0;
        end else if (sched.sample_valid && fire[ch] && !inject_due[ch]) begin
          inject_due[ch]   <= 1'b1;
          inject_flush[ch] <= fire_flush[ch];
        end
      end
    end
  end

  assign sched.sample_count = sample_count;
  assign sched.active_en    = active_en;
  assign sched.inject_due   = inject_due;
  assign sched.inject_flush = inject_flush;
  assign sched.pend_en      = pend_en;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_pend
    assign sched.pend_rate[ch] = pend_rate[ch];
    assign sched.pend_bank[ch] = pend_bank[ch];
    assign sched.pend_freq[ch] = pend_freq[ch];
  end

endmodule

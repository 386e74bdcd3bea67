// Input sample acceptance and the per-sample sweep over the channels in use.
module rdm_chan_sweep
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH    = 48,
    parameter int unsigned REUSE_GAP = 5    // issue cycles between two slots of one channel
) (
    input logic clk,
    input logic rst_n,

    // input stream
    input logic              in_valid,
    input logic [2*IN_W-1:0] in_data,

    // control
    input  logic [STAMP_W-1:0] sample_count,
    input  logic [ NUM_CH-1:0] active_en,
    input  logic [ NUM_CH-1:0] inject_due,
    input  logic [ NUM_CH-1:0] inject_flush,
    output logic               sample_valid,
    output logic               overrun,

    // slot issue
    output logic                      slot_valid,
    output logic        [   CH_W-1:0] slot_ch,
    output logic                      slot_process,  // the channel was enabled for this sample
    output logic                      slot_inject,
    output logic                      slot_flush,
    output logic        [STAMP_W-1:0] slot_stamp,
    output logic signed [   IN_W-1:0] slot_i,
    output logic signed [   IN_W-1:0] slot_q
);

  localparam int unsigned GAP_W = $clog2(REUSE_GAP + 1);
  localparam int unsigned PREFIX_LEVELS = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // INPUT REGISTER
  logic              input_valid;
  logic [2*IN_W-1:0] input_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_valid <= 1'b0;
    end else begin
      input_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    input_data <= in_data;
  end

  // ACCEPTANCE
  logic              list_load;  // cycle after acceptance
  logic [NUM_CH-1:0] remaining;
  logic [NUM_CH-1:0] remaining_next;
  logic              busy;  // list_load or any channel remaining
  logic              accept;

  assign accept       = input_valid && !busy;
  assign sample_valid = accept;
  assign overrun      = input_valid && busy;

  logic signed [   IN_W-1:0] sample_i;
  logic signed [   IN_W-1:0] sample_q;
  logic        [STAMP_W-1:0] sample_stamp;

  always_ff @(posedge clk) begin
    if (accept) begin
      sample_i     <= input_data[IN_W-1:0];
      sample_q     <= input_data[2*IN_W-1:IN_W];
      sample_stamp <= sample_count;
    end
  end

  // SWEEP LIST
  logic [NUM_CH-1:0] enabled_list;
  logic [NUM_CH-1:0] inject_list;
  logic [NUM_CH-1:0] flush_list;
  logic [NUM_CH-1:0] lowest;
  logic              sweep_started;
  logic [ GAP_W-1:0] since_issue;
  logic              gap_ok;
  logic              issue;

  // Lowest channel left by a prefix OR of log depth, because the sweep list is
  // too wide for a carry chain in one cycle.
  logic [NUM_CH-1:0] below[PREFIX_LEVELS+1];

  // A sized concatenation rather than a shift, which a one-channel build would shift out whole
  always_comb begin
    below[0] = NUM_CH'({remaining, 1'b0});
    for (int unsigned level = 0; level < PREFIX_LEVELS; level++) begin
      below[level+1] = below[level] | (below[level] << (1 << level));
    end
  end

  assign lowest = remaining & ~below[PREFIX_LEVELS];
  assign gap_ok = sweep_started || (since_issue >= GAP_W'(REUSE_GAP - 1));
  assign issue  = (|remaining) && gap_ok;

  always_comb begin
    if (list_load) begin
      remaining_next = active_en | inject_due;
    end else if (issue) begin
      remaining_next = remaining & below[PREFIX_LEVELS];
    end else begin
      remaining_next = remaining;
    end
  end

  // Busy is registered from the next state to keep the wide OR of remaining out of overrun and
  // sample_valid, which feed counters in control.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_load     <= 1'b0;
      remaining     <= '0;
      busy          <= 1'b0;
      sweep_started <= 1'b0;
      since_issue   <= GAP_W'(REUSE_GAP);
    end else begin
      list_load <= accept;
      remaining <= remaining_next;
      busy      <= accept || (|remaining_next);

      if (list_load) begin
        sweep_started <= 1'b0;
      end else if (issue) begin
        sweep_started <= 1'b1;
      end

      if (issue) begin
        since_issue <= '0;
      end else if (since_issue != GAP_W'(REUSE_GAP)) begin
        since_issue <= since_issue + GAP_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_load) begin
      enabled_list <= active_en;
      inject_list  <= inject_due;
      flush_list   <= inject_flush;
    end
  end

  // SLOT REGISTER
  logic [CH_W-1:0] lowest_ch;

  always_comb begin
    lowest_ch = '0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      if (lowest[ch]) begin
        lowest_ch = CH_W'(ch);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
    end else begin
      slot_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      slot_ch      <= lowest_ch;
      slot_process <= |(lowest & enabled_list);
      slot_inject  <= |(lowest & inject_list);
      slot_flush   <= |(lowest & flush_list);
      slot_stamp   <= sample_stamp;
      slot_i       <= sample_i;
      slot_q       <= sample_q;
    end
  end

endmodule

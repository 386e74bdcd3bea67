// Restoring divider, one quotient bit every SLICES cycles, for the few quotients a command needs.
module rdm_ra_can_div #(
    parameter int unsigned NUM_W  = 17,
    parameter int unsigned DEN_W  = 9,
    parameter int unsigned QUO_W  = 17,
    parameter int unsigned SLICES = 1    // slices of the compare, and cycles a quotient bit
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic [NUM_W-1:0] numerator,
    input  logic [DEN_W-1:0] denominator,
    output logic             done,         // one cycle, quotient valid until the next start
    output logic [QUO_W-1:0] quotient      // all ones where the quotient does not fit
);

  localparam int unsigned BASE_W = (NUM_W > DEN_W + QUO_W ? NUM_W : DEN_W + QUO_W) + 1;
  localparam int unsigned SLICE_W = (BASE_W + SLICES - 1) / SLICES;
  localparam int unsigned WIDE_W = SLICE_W * SLICES;
  localparam int unsigned STEP_W = $clog2(QUO_W + 1);
  localparam int unsigned PHASE_W = SLICES > 1 ? $clog2(SLICES) : 1;

  logic               running;
  logic [ STEP_W-1:0] bit_index;
  logic [PHASE_W-1:0] phase;  // cycle within a step
  logic               decide;
  logic [ WIDE_W-1:0] remainder;
  logic [ WIDE_W-1:0] trial;
  logic [ WIDE_W-1:0] difference;
  logic               fits;  // trial is not above remainder

  assign decide = running && phase == PHASE_W'(SLICES - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running   <= 1'b0;
      done      <= 1'b0;
      bit_index <= '0;
      phase     <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running   <= 1'b1;
        bit_index <= STEP_W'(QUO_W - 1);
        phase     <= '0;
      end else if (decide) begin
        bit_index <= bit_index - 1'b1;
        phase     <= '0;
        if (bit_index == '0) begin
          running <= 1'b0;
          done    <= 1'b1;
        end
      end else if (running) begin
        phase <= phase + 1'b1;
      end
    end
  end

  // COMPARE
  // The borrow out of each slice but the top one is registered. remainder and trial hold still
  // through the SLICES cycles of a step, so the borrow has crossed every slice when it decides.
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    logic             borrow_in;
    logic [SLICE_W:0] part;

    if (s == 0) begin : g_first
      assign borrow_in = 1'b0;
    end else begin : g_next
      assign borrow_in = g_slice[s-1].g_borrow.borrow_q;
    end

    assign part = {1'b0, remainder[s*SLICE_W+:SLICE_W]} - {1'b0, trial[s*SLICE_W+:SLICE_W]} -
        (SLICE_W + 1)'(borrow_in);
    assign difference[s*SLICE_W+:SLICE_W] = part[SLICE_W-1:0];

    if (s + 1 < SLICES) begin : g_borrow
      logic borrow_q;

      always_ff @(posedge clk) borrow_q <= part[SLICE_W];
    end else begin : g_fits
      assign fits = !part[SLICE_W];
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      remainder <= WIDE_W'(numerator);
      quotient  <= '0;
    end else if (decide && fits) begin
      remainder           <= difference;
      quotient[bit_index] <= 1'b1;
    end
  end

  // The shifted denominator is kept in a register and moved one place a step, so that no
  // barrel shifter sits ahead of the compare. The denominator must hold still while running.
  always_ff @(posedge clk) begin
    if (start) trial <= WIDE_W'(denominator) << (QUO_W - 1);
    else if (decide) trial <= trial >> 1;
  end

endmodule

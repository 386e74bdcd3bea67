// Restoring divider, one quotient bit a cycle, for the few quotients a command needs.
module rdm_ra_can_div #(
    parameter int unsigned NUM_W = 17,
    parameter int unsigned DEN_W = 9,
    parameter int unsigned QUO_W = 17
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic [NUM_W-1:0] numerator,
    input  logic [DEN_W-1:0] denominator,
    output logic             done,         // one cycle, quotient valid until the next start
    output logic [QUO_W-1:0] quotient      // all ones where the quotient does not fit
);

  localparam int unsigned WIDE_W = (NUM_W > DEN_W + QUO_W ? NUM_W : DEN_W + QUO_W) + 1;
  localparam int unsigned STEP_W = $clog2(QUO_W + 1);

  logic              running;
  logic [STEP_W-1:0] bit_index;
  logic [WIDE_W-1:0] remainder;
  logic [WIDE_W-1:0] trial;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running   <= 1'b0;
      done      <= 1'b0;
      bit_index <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running   <= 1'b1;
        bit_index <= STEP_W'(QUO_W - 1);
      end else if (running) begin
        bit_index <= bit_index - 1'b1;
        if (bit_index == '0) begin
          running <= 1'b0;
          done    <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      remainder <= WIDE_W'(numerator);
      quotient  <= '0;
    end else if (running && remainder >= trial) begin
      remainder           <= remainder - trial;
      quotient[bit_index] <= 1'b1;
    end
  end

  // The shifted denominator is kept in a register and moved one place a step, so that no
  // barrel shifter sits ahead of the compare. The denominator must hold still while running.
  always_ff @(posedge clk) begin
    if (start) trial <= WIDE_W'(denominator) << (QUO_W - 1);
    else if (running) trial <= trial >> 1;
  end

endmodule

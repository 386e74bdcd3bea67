// Picks the strongest eligible position and the strongest one at least a symbol away from it.
module rdm_ra_det_pick
  import rdm_ra_pkg::*;
  import rdm_ra_det_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic        [IDX_W-1:0] positions,
    input  logic                    pos_valid,
    input  logic        [IDX_W-1:0] pos_index,
    input  logic signed [  C_W-1:0] pos_c_re,
    input  logic signed [  C_W-1:0] pos_c_im,
    input  logic        [  T_W-1:0] pos_total,
    input  logic        [  F_W-1:0] pos_mag,
    input  logic                    pos_eligible,
    output logic                    done,
    output logic        [      1:0] count,
    output rec_t                    first,
    output rec_t                    second
);

  localparam int unsigned AWAY = 4;  // positions, one symbol
  localparam int unsigned HISTORY = AWAY;

  // WINDOW
  // After position j arrives, the window holds F of j-4 .. j and the centre is j-2.
  logic [WINDOW-1:0][F_W-1:0] window;
  rec_t                       centre;
  rec_t                       behind;  // position j-1
  rec_t                       newest;  // position j
  logic                       evaluate;
  logic                       last_in;

  always_ff @(posedge clk) begin
    if (pos_valid) begin
      window <= {pos_mag, window[WINDOW-1:1]};
      newest <= '{pos_eligible, pos_index, '0, pos_c_re, pos_c_im, pos_total};
      behind <= newest;
      centre <= behind;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      evaluate <= 1'b0;
      last_in  <= 1'b0;
    end else begin
      evaluate <= pos_valid && pos_index >= IDX_W'(AWAY);
      last_in  <= pos_valid && pos_index == positions - 1'b1;
    end
  end

  rec_t current;

  always_comb begin
    current      = centre;
    current.fwin = window;
  end

  // RUNNING CHOICE
  // held is the best eligible position at least AWAY behind the one under evaluation. When a new
  // best appears, held is exactly the best of everything left of it that may pair with it.
  rec_t history[HISTORY];
  rec_t held;
  rec_t held_next;
  rec_t best;
  rec_t left;
  rec_t right;

  function automatic logic stronger(logic a_valid, logic [F_W-1:0] a_mag, logic b_valid,
                                    logic [F_W-1:0] b_mag);
    return a_valid && (!b_valid || a_mag > b_mag);
  endfunction

  assign held_next = stronger(
      history[HISTORY-1].valid, history[HISTORY-1].fwin[2], held.valid, held.fwin[2]
  ) ? history[HISTORY-1] : held;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int k = 0; k < HISTORY; k++) begin
        history[k].valid <= 1'b0;
      end
      held.valid  <= 1'b0;
      best.valid  <= 1'b0;
      left.valid  <= 1'b0;
      right.valid <= 1'b0;
    end else if (evaluate) begin
      history[0] <= current;
      for (int k = 1; k < HISTORY; k++) begin
        history[k] <= history[k-1];
      end
      held <= held_next;
      if (stronger(current.valid, current.fwin[2], best.valid, best.fwin[2])) begin
        best        <= current;
        left        <= held_next;
        right.valid <= 1'b0;
      end else if (current.valid && best.valid &&
                   current.index >= best.index + IDX_W'(AWAY) &&
                   stronger(
              current.valid, current.fwin[2], right.valid, right.fwin[2]
          )) begin
        right <= current;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      done <= 1'b0;
    end else if (last_in) begin
      done <= 1'b1;
    end
  end

  // RESULT
  // A tie between the two sides goes to the left one, the lower position.
  assign first  = best;
  assign second = stronger(right.valid, right.fwin[2], left.valid, left.fwin[2]) ? right : left;
  assign count  = {1'b0, best.valid} + {1'b0, second.valid};

endmodule

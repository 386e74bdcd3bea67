// Rolling sum of the rate units and pages charged to every channel.
module rdm_ctrl_admit #(
    parameter  int unsigned NUM_CH      = 48,
    parameter  int unsigned RATE_BUDGET = 96,
    parameter  int unsigned POOL_PAGES  = 512,
    parameter  int unsigned PAGE_CNT_W  = 10,
    localparam int unsigned IDX_W       = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input rdm_pkg::apply_state_e                  state       [NUM_CH],
    input logic                  [    NUM_CH-1:0] active_en,
    input rdm_pkg::rate_e                         active_rate [NUM_CH],
    input logic                  [PAGE_CNT_W-1:0] active_quota[NUM_CH],
    input logic                  [    NUM_CH-1:0] pend_en,
    input rdm_pkg::rate_e                         pend_rate   [NUM_CH],
    input logic                  [PAGE_CNT_W-1:0] pend_quota  [NUM_CH],
    input logic                  [PAGE_CNT_W-1:0] held        [NUM_CH],

    // candidate set of a command; start restarts the scan with it
    input  logic                  cand_start,
    input  logic [     IDX_W-1:0] cand_ch,
    input  logic [           2:0] cand_units,
    input  logic [PAGE_CNT_W-1:0] cand_quota,
    output logic                  cand_done,
    output logic                  cand_ok,

    output logic [           7:0] rate_used,
    output logic [PAGE_CNT_W-1:0] pages_used
);

  import rdm_pkg::*;

  localparam int unsigned SUM_W = 16;

  function automatic logic [2:0] units_of(logic enable, rate_e rate);
    if (!enable) begin
      return 3'd0;
    end
    return 3'(rate_units(rate));
  endfunction

  function automatic logic [PAGE_CNT_W-1:0] page_max(logic [PAGE_CNT_W-1:0] a,
                                                     logic [PAGE_CNT_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // SCAN
  logic [IDX_W-1:0] index;
  logic             eval;  // this pass carries a candidate
  logic             pass_last;

  assign pass_last = (32'(index) == NUM_CH - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index <= '0;
      eval  <= 1'b0;
    end else if (cand_start) begin
      index <= '0;
      eval  <= 1'b1;
    end else begin
      index <= pass_last ? '0 : index + 1'b1;
      if (pass_last) begin
        eval <= 1'b0;
      end
    end
  end

  // CHARGE OF ONE CHANNEL
  logic                  is_cand;
  logic                  busy;
  logic [           2:0] units_active;
  logic [           2:0] units_other;
  logic [PAGE_CNT_W-1:0] pages_other;
  logic [           2:0] charge_units;
  logic [PAGE_CNT_W-1:0] charge_pages;

  assign is_cand      = eval && (index == cand_ch);
  assign busy         = (state[index] != AP_IDLE);
  assign units_active = units_of(active_en[index], active_rate[index]);

  always_comb begin
    units_other = '0;
    pages_other = '0;
    if (is_cand) begin
      units_other = cand_units;
      pages_other = cand_quota;
    end else if (busy) begin
      units_other = units_of(pend_en[index], pend_rate[index]);
      pages_other = pend_quota[index];
    end
  end

  assign charge_units = (units_other > units_active) ? units_other : units_active;
  assign charge_pages = page_max(page_max(active_quota[index], pages_other), held[index]);

  // ACCUMULATE
  logic                  step_valid;
  logic                  step_last;
  logic                  step_eval;
  logic [           2:0] step_units;
  logic [PAGE_CNT_W-1:0] step_pages;
  logic [     SUM_W-1:0] sum_units;
  logic [     SUM_W-1:0] sum_pages;
  logic [     SUM_W-1:0] total_units;
  logic [     SUM_W-1:0] total_pages;

  always_ff @(posedge clk) begin
    if (!rst_n || cand_start) begin
      step_valid <= 1'b0;
    end else begin
      step_valid <= 1'b1;
    end
    step_last  <= pass_last;
    step_eval  <= eval;
    step_units <= charge_units;
    step_pages <= charge_pages;
  end

  assign total_units = sum_units + SUM_W'(step_units);
  assign total_pages = sum_pages + SUM_W'(step_pages);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_units  <= '0;
      sum_pages  <= '0;
      rate_used  <= '0;
      pages_used <= '0;
    end else if (cand_start) begin
      sum_units <= '0;
      sum_pages <= '0;
    end else if (step_valid) begin
      sum_units <= step_last ? '0 : total_units;
      sum_pages <= step_last ? '0 : total_pages;
      if (step_last && !step_eval) begin
        rate_used  <= 8'(total_units);
        pages_used <= PAGE_CNT_W'(total_pages);
      end
    end
  end

  assign cand_done = step_valid && step_last && step_eval;
  assign cand_ok   = (32'(total_units) <= RATE_BUDGET) && (32'(total_pages) <= POOL_PAGES);

endmodule

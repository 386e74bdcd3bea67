// Per-slot NCO, mixer and CIC decimator over the channel contexts.
module rdm_chan_slot
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic clk,
    input logic rst_n,

    // slot from the sweep
    input logic                      slot_valid,
    input logic        [   CH_W-1:0] slot_ch,
    input logic                      slot_process,
    input logic                      slot_inject,
    input logic                      slot_flush,
    input logic        [STAMP_W-1:0] slot_stamp,
    input logic signed [   IN_W-1:0] slot_i,
    input logic signed [   IN_W-1:0] slot_q,

    // frozen new sets from control
    input logic  [NUM_CH-1:0] pend_en,
    input rate_e              pend_rate[NUM_CH],
    input logic  [BANK_W-1:0] pend_bank[NUM_CH],
    input logic  [      31:0] pend_freq[NUM_CH],

    // FIR queue entry
    output logic                      push,
    output logic        [   CH_W-1:0] push_ch,
    output logic        [STAMP_W-1:0] push_stamp,
    output logic                      push_data,   // a CIC output comes with the entry
    output logic                      push_apply,
    output logic                      push_flush,
    output rate_e                     push_rate,
    output logic        [ BANK_W-1:0] push_bank,
    output logic signed [ SAMP_W-1:0] push_i,
    output logic signed [ SAMP_W-1:0] push_q
);

  localparam int unsigned CH_ADDR_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned DPHASE_W = $clog2(CIC_DECIM);
  localparam int unsigned NCO_W = 2 * PHASE_W + DPHASE_W;
  localparam int unsigned CIC_CTX_W = 2 * CIC_ORDER * CIC_W;
  localparam int unsigned SIDE_W = CH_W + STAMP_W + 4 + 2 + BANK_W;

  // NCO CONTEXT
  logic                 nco_wr_en;
  logic [CH_ADDR_W-1:0] nco_wr_ch;
  logic [    NCO_W-1:0] nco_wr_data;
  logic [    NCO_W-1:0] nco_rd_data;

  rdm_ram_2p #(
      .DEPTH(NUM_CH),
      .WIDTH(NCO_W)
  ) u_nco_ctx (
      .clk    (clk),
      .wr_en  (nco_wr_en),
      .wr_addr(nco_wr_ch),
      .wr_data(nco_wr_data),
      .rd_en  (slot_valid),
      .rd_addr(slot_ch[CH_ADDR_W-1:0]),
      .rd_data(nco_rd_data)
  );

  // NEW SET
  logic                      p2_valid;
  logic        [   CH_W-1:0] p2_ch;
  logic                      p2_process;
  logic                      p2_inject;
  logic                      p2_flush;
  logic        [STAMP_W-1:0] p2_stamp;
  logic signed [   IN_W-1:0] p2_i;
  logic signed [   IN_W-1:0] p2_q;
  logic                      p2_new_en;
  rate_e                     p2_new_rate;
  logic        [ BANK_W-1:0] p2_new_bank;
  logic        [PHASE_W-1:0] p2_new_freq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    p2_ch       <= slot_ch;
    p2_process  <= slot_process;
    p2_inject   <= slot_inject;
    p2_flush    <= slot_flush;
    p2_stamp    <= slot_stamp;
    p2_i        <= slot_i;
    p2_q        <= slot_q;
    p2_new_en   <= pend_en[slot_ch[CH_ADDR_W-1:0]];
    p2_new_rate <= pend_rate[slot_ch[CH_ADDR_W-1:0]];
    p2_new_bank <= pend_bank[slot_ch[CH_ADDR_W-1:0]];
    p2_new_freq <= pend_freq[slot_ch[CH_ADDR_W-1:0]];
  end

  // NCO UPDATE
  logic [ PHASE_W-1:0] phase;
  logic [ PHASE_W-1:0] freq;
  logic [DPHASE_W-1:0] dphase;
  logic [ PHASE_W-1:0] phase_advanced;
  logic [ PHASE_W-1:0] phase_next;
  logic [ PHASE_W-1:0] freq_next;
  logic [DPHASE_W-1:0] dphase_next;
  logic                take;  // this sample completes a CIC output

  assign {dphase, freq, phase} = nco_rd_data;
  assign phase_advanced        = phase + freq;
  assign take                  = p2_process && (dphase == DPHASE_W'(CIC_DECIM - 1));

  // An apply keeps the phase only when the channel stays enabled.
  always_comb begin
    if (p2_inject) begin
      phase_next  = (p2_process && p2_new_en) ? phase_advanced : '0;
      freq_next   = p2_new_freq;
      dphase_next = '0;
    end else begin
      phase_next  = phase_advanced;
      freq_next   = freq;
      dphase_next = dphase + DPHASE_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_wr_en <= 1'b0;
    end else begin
      nco_wr_en <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    nco_wr_ch   <= p2_ch[CH_ADDR_W-1:0];
    nco_wr_data <= {dphase_next, freq_next, phase_next};
  end

  // MIXER
  typedef struct packed {
    logic [CH_W-1:0]    ch;
    logic [STAMP_W-1:0] stamp;
    logic               process;
    logic               inject;
    logic               flush;
    logic               take;
    rate_e              rate;
    logic [BANK_W-1:0]  bank;
  } side_t;

  logic                     mix_valid;
  logic signed [ MIX_W-1:0] mix_i;
  logic signed [ MIX_W-1:0] mix_q;
  logic        [SIDE_W-1:0] mix_side;
  side_t                    mix_fields;

  rdm_chan_cordic #(
      .SIDE_W(SIDE_W)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p2_valid),
      .in_i(p2_i),
      .in_q(p2_q),
      .in_theta(phase[PHASE_W-1-:18]),
      .in_side({p2_ch, p2_stamp, p2_process, p2_inject, p2_flush, take, p2_new_rate, p2_new_bank}),
      .out_valid(mix_valid),
      .out_i(mix_i),
      .out_q(mix_q),
      .out_side(mix_side)
  );

  assign mix_fields = side_t'(mix_side);

  // CIC PIPELINE CONTROL
  localparam int unsigned CIC_STAGES = 8;  // mixer output to queue push


  logic  cic_valid[CIC_STAGES];
  side_t cic_side [CIC_STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < CIC_STAGES; stage++) begin
        cic_valid[stage] <= 1'b0;
      end
    end else begin
      cic_valid[0] <= mix_valid;
      for (int unsigned stage = 1; stage < CIC_STAGES; stage++) begin
        cic_valid[stage] <= cic_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    cic_side[0] <= mix_fields;
    for (int unsigned stage = 1; stage < CIC_STAGES; stage++) begin
      cic_side[stage] <= cic_side[stage-1];
    end
  end

  // INTEGRATOR CONTEXT
  logic                 integ_rd_en;
  logic                 integ_wr_en;
  logic [CIC_CTX_W-1:0] integ_rd_data;
  logic [CIC_CTX_W-1:0] integ_wr_data;

  assign integ_rd_en = mix_valid && mix_fields.process;

  rdm_ram_2p #(
      .DEPTH  (NUM_CH),
      .WIDTH  (CIC_CTX_W),
      .OUT_REG(1'b1)
  ) u_integ_ctx (
      .clk    (clk),
      .wr_en  (integ_wr_en),
      .wr_addr(cic_side[3].ch[CH_ADDR_W-1:0]),
      .wr_data(integ_wr_data),
      .rd_en  (integ_rd_en),
      .rd_addr(mix_fields.ch[CH_ADDR_W-1:0]),
      .rd_data(integ_rd_data)
  );

  // MIXER OUTPUT DELAY
  logic signed [MIX_W-1:0] mix_i_q1;
  logic signed [MIX_W-1:0] mix_q_q1;
  logic signed [MIX_W-1:0] mix_i_q2;
  logic signed [MIX_W-1:0] mix_q_q2;

  always_ff @(posedge clk) begin
    mix_i_q1 <= mix_i;
    mix_q_q1 <= mix_q;
    mix_i_q2 <= mix_i_q1;
    mix_q_q2 <= mix_q_q1;
  end

  // INTEGRATORS, FIRST HALF
  logic [CIC_W-1:0] integ_old  [2] [CIC_ORDER];
  logic [CIC_W-1:0] mix_wide   [2];
  logic [CIC_W-1:0] integ_one  [2];
  logic [CIC_W-1:0] integ_two  [2];
  logic [CIC_W-1:0] integ_three[2];
  logic [CIC_W-1:0] integ_four [2];
  logic [CIC_W-1:0] integ_one_q[2];
  logic [CIC_W-1:0] integ_two_q[2];

  always_comb begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      for (int unsigned stage = 0; stage < CIC_ORDER; stage++) begin
        integ_old[rail][stage] = integ_rd_data[(rail*CIC_ORDER+stage)*CIC_W+:CIC_W];
      end
    end
  end

  assign mix_wide[0] = CIC_W'(mix_i_q2);
  assign mix_wide[1] = CIC_W'(mix_q_q2);

  logic [CIC_W-1:0] integ_hold_three[2];
  logic [CIC_W-1:0] integ_hold_four [2];

  always_ff @(posedge clk) begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      integ_one[rail]        <= integ_old[rail][0] + mix_wide[rail];
      integ_two[rail]        <= integ_old[rail][1] + integ_old[rail][0] + mix_wide[rail];
      integ_hold_three[rail] <= integ_old[rail][2];
      integ_hold_four[rail]  <= integ_old[rail][3];
    end
  end

  // INTEGRATORS, SECOND HALF
  always_ff @(posedge clk) begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      integ_one_q[rail] <= integ_one[rail];
      integ_two_q[rail] <= integ_two[rail];
      integ_three[rail] <= integ_hold_three[rail] + integ_two[rail];
      integ_four[rail]  <= integ_hold_four[rail] + integ_hold_three[rail] + integ_two[rail];
    end
  end

  // A restart clears the state after the old set has used it.
  always_comb begin
    integ_wr_data = '0;
    if (!cic_side[3].inject) begin
      for (int unsigned rail = 0; rail < 2; rail++) begin
        integ_wr_data[(rail*CIC_ORDER+0)*CIC_W+:CIC_W] = integ_one_q[rail];
        integ_wr_data[(rail*CIC_ORDER+1)*CIC_W+:CIC_W] = integ_two_q[rail];
        integ_wr_data[(rail*CIC_ORDER+2)*CIC_W+:CIC_W] = integ_three[rail];
        integ_wr_data[(rail*CIC_ORDER+3)*CIC_W+:CIC_W] = integ_four[rail];
      end
    end
  end

  assign integ_wr_en = cic_valid[3] && (cic_side[3].process || cic_side[3].inject);

  // COMB CONTEXT
  logic                 comb_rd_en;
  logic                 comb_wr_en;
  logic [CIC_CTX_W-1:0] comb_rd_data;
  logic [CIC_CTX_W-1:0] comb_wr_data;

  assign comb_rd_en = cic_valid[1] && cic_side[1].take;

  rdm_ram_2p #(
      .DEPTH  (NUM_CH),
      .WIDTH  (CIC_CTX_W),
      .OUT_REG(1'b1)
  ) u_comb_ctx (
      .clk    (clk),
      .wr_en  (comb_wr_en),
      .wr_addr(cic_side[5].ch[CH_ADDR_W-1:0]),
      .wr_data(comb_wr_data),
      .rd_en  (comb_rd_en),
      .rd_addr(cic_side[1].ch[CH_ADDR_W-1:0]),
      .rd_data(comb_rd_data)
  );

  // COMBS
  logic [CIC_W-1:0] delay_old[2][CIC_ORDER];
  logic [CIC_W-1:0] comb_zero[2];
  logic [CIC_W-1:0] comb_one[2];
  logic [CIC_W-1:0] comb_two[2];
  logic [CIC_W-1:0] comb_three[2];
  logic [CIC_W-1:0] comb_four[2];
  logic [CIC_W-1:0] hold_zero[2];
  logic [CIC_W-1:0] hold_one[2];
  logic [CIC_W-1:0] hold_delay_three[2];
  logic [CIC_W-1:0] hold_delay_four[2];

  always_comb begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      for (int unsigned stage = 0; stage < CIC_ORDER; stage++) begin
        delay_old[rail][stage] = comb_rd_data[(rail*CIC_ORDER+stage)*CIC_W+:CIC_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      hold_zero[rail]        <= integ_four[rail];
      hold_one[rail]         <= integ_four[rail] - delay_old[rail][0];
      comb_two[rail]         <= integ_four[rail] - delay_old[rail][0] - delay_old[rail][1];
      hold_delay_three[rail] <= delay_old[rail][2];
      hold_delay_four[rail]  <= delay_old[rail][3];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      comb_zero[rail]  <= hold_zero[rail];
      comb_one[rail]   <= hold_one[rail];
      comb_three[rail] <= comb_two[rail] - hold_delay_three[rail];
      comb_four[rail]  <= comb_two[rail] - hold_delay_three[rail] - hold_delay_four[rail];
    end
  end

  logic [CIC_W-1:0] comb_two_q[2];

  always_ff @(posedge clk) begin
    comb_two_q <= comb_two;
  end

  always_comb begin
    comb_wr_data = '0;
    if (!cic_side[5].inject) begin
      for (int unsigned rail = 0; rail < 2; rail++) begin
        comb_wr_data[(rail*CIC_ORDER+0)*CIC_W+:CIC_W] = comb_zero[rail];
        comb_wr_data[(rail*CIC_ORDER+1)*CIC_W+:CIC_W] = comb_one[rail];
        comb_wr_data[(rail*CIC_ORDER+2)*CIC_W+:CIC_W] = comb_two_q[rail];
        comb_wr_data[(rail*CIC_ORDER+3)*CIC_W+:CIC_W] = comb_three[rail];
      end
    end
  end

  assign comb_wr_en = cic_valid[5] && (cic_side[5].take || cic_side[5].inject);

  // CIC OUTPUT
  logic signed [CIC_W:0]   round_wide [2];
  logic signed [SAMP_W-1:0] cic_out   [2];

  always_comb begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      round_wide[rail] = $signed({comb_four[rail][CIC_W-1], comb_four[rail]}) +
          (CIC_W + 1)'(2 ** (CIC_SHIFT - 1));
      cic_out[rail] = SAMP_W'(round_wide[rail] >>> CIC_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push <= 1'b0;
    end else begin
      push <= cic_valid[5] && (cic_side[5].take || cic_side[5].inject);
    end
  end

  always_ff @(posedge clk) begin
    push_ch    <= cic_side[5].ch;
    push_stamp <= cic_side[5].stamp;
    push_data  <= cic_side[5].take;
    push_apply <= cic_side[5].inject;
    push_flush <= cic_side[5].flush;
    push_rate  <= cic_side[5].rate;
    push_bank  <= cic_side[5].bank;
    push_i     <= cic_out[0];
    push_q     <= cic_out[1];
  end

endmodule

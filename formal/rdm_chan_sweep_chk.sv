// Sweep membership, order, length and input overrun of the channelizer.
module rdm_chan_sweep_chk #(
    parameter  int unsigned NUM_CH = 48,
    localparam int unsigned IDX_W  = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tvalid,

    // control side
    input logic              sample_valid,
    input logic              overrun,
    input logic [NUM_CH-1:0] active_en,
    input logic [NUM_CH-1:0] inject_due,
    input logic [NUM_CH-1:0] inject_flush,
    input logic              inject_valid,
    input logic [       5:0] inject_ch,

    // slots leaving the sweep sequencer
    input logic       slot_valid,
    input logic [5:0] slot_ch,
    input logic       slot_process,
    input logic       slot_inject,
    input logic       slot_flush
);

  // The first slot of a sweep can wait two cycles for the integrator write-back of the last slot
  // before it, so a sweep ends at most NUM_CH + 4 cycles after its sample is accepted.
  localparam int unsigned SWEEP_CYCLES = NUM_CH + 4;
  localparam int unsigned AGE_W = $clog2(SWEEP_CYCLES + 2);

  // SWEEP MODEL
  // The sweep list of a sample is taken in the cycle after its acceptance, when control has
  // raised the injections due for it.
  logic              arrived;  // a sample reached the input register
  logic              list_cycle;
  logic [NUM_CH-1:0] member_now;
  logic [NUM_CH-1:0] member;
  logic [NUM_CH-1:0] process_list;
  logic [NUM_CH-1:0] inject_list;
  logic [NUM_CH-1:0] flush_list;
  logic [NUM_CH-1:0] issued;  // slots of this sweep already out
  logic [NUM_CH-1:0] slot_here;
  logic [NUM_CH-1:0] left_now;
  logic [ IDX_W-1:0] last_ch;
  logic              sweep_busy;
  logic [ AGE_W-1:0] age;  // cycles since the acceptance, saturating

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      slot_here[ch] = slot_valid && (slot_ch == 6'(ch));
    end
  end

  assign member_now = list_cycle ? (active_en | inject_due) : member;
  assign left_now   = member_now & ~(list_cycle ? '0 : issued) & ~slot_here;
  assign sweep_busy = list_cycle || (left_now != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived    <= 1'b0;
      list_cycle <= 1'b0;
      member     <= '0;
      issued     <= '0;
      age        <= '0;
    end else begin
      arrived    <= s_axis_tvalid;
      list_cycle <= sample_valid;
      if (list_cycle) begin
        member       <= active_en | inject_due;
        process_list <= active_en;
        inject_list  <= inject_due;
        flush_list   <= inject_due & inject_flush;
        issued       <= '0;
      end else begin
        issued <= issued | slot_here;
      end
      if (sample_valid) begin
        age <= AGE_W'(1);
      end else if (32'(age) <= SWEEP_CYCLES) begin
        age <= age + 1'b1;
      end
    end
    if (slot_valid) begin
      last_ch <= slot_ch[IDX_W-1:0];
    end
  end

  logic slot_known;
  logic member_bad;
  logic order_bad;
  logic bound_bad;
  logic overrun_bad;
  logic marker_bad;

  assign slot_known = 32'(slot_ch) < NUM_CH;
  assign member_bad  = slot_valid && !(slot_known && !list_cycle && member[slot_ch[IDX_W-1:0]] &&
                                       !issued[slot_ch[IDX_W-1:0]]);
  assign order_bad = slot_valid && !list_cycle && (issued != '0) && (slot_ch[IDX_W-1:0] <= last_ch);
  assign bound_bad = (32'(age) >= SWEEP_CYCLES) && (left_now != '0);
  assign overrun_bad = (sample_valid != (arrived && !sweep_busy)) || (overrun != (arrived && sweep_busy));
  assign marker_bad  = slot_valid && slot_known &&
                       ((slot_process != process_list[slot_ch[IDX_W-1:0]]) ||
                        (slot_inject != inject_list[slot_ch[IDX_W-1:0]]) ||
                        (slot_inject && slot_flush != flush_list[slot_ch[IDX_W-1:0]]) ||
                        (inject_valid != slot_inject) || (inject_valid && inject_ch != slot_ch));

`ifdef FORMAL
  // PROOF PROPERTIES
  sweep_members :
  assert property (@(posedge clk) disable iff (!rst_n) !member_bad);
  sweep_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad);
  sweep_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !bound_bad);
  overrun_rule :
  assert property (@(posedge clk) disable iff (!rst_n) !overrun_bad);
  marker_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !marker_bad);

  // REACHABILITY
  cover_full_sweep :
  cover property (@(posedge clk) disable iff (!rst_n)
                                    slot_here[NUM_CH-1] && issued == NUM_CH'((1 << (NUM_CH - 1)) - 1));
  cover_marker :
  cover property (@(posedge clk) disable iff (!rst_n) slot_valid && slot_inject && slot_process);
  cover_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) overrun && list_cycle == 1'b0);
  cover_bound_met :
  cover property (@(posedge clk) disable iff (!rst_n)
                                    slot_valid && !list_cycle && left_now == '0 && 32'(age) == SWEEP_CYCLES);
`else
  // SIMULATION PROPERTIES
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); sweep_members :
  assert property (slot_valid |-> slot_known && !list_cycle &&
                                  member[slot_ch[IDX_W-1:0]] && !issued[slot_ch[IDX_W-1:0]])
  else $error("rdm_chan: slot of channel %0d is not owed by the sweep", slot_ch);

  sweep_order :
  assert property (slot_valid && !list_cycle && issued != '0 |-> slot_ch[IDX_W-1:0] > last_ch)
  else $error("rdm_chan: slot of channel %0d out of ascending order", slot_ch);

  sweep_bound :
  assert property (sample_valid |-> ##[1:SWEEP_CYCLES] (!list_cycle && left_now == '0))
  else $error("rdm_chan: sweep took more than %0d cycles", SWEEP_CYCLES);

  overrun_rule :
  assert property (sample_valid == (arrived && !sweep_busy) && overrun == (arrived && sweep_busy))
  else $error("rdm_chan: sample acceptance or overrun does not follow the sweep");

  marker_slot :
  assert property (slot_valid && slot_known |->
                                slot_process == process_list[slot_ch[IDX_W-1:0]] &&
                                slot_inject == inject_list[slot_ch[IDX_W-1:0]] &&
                                (!slot_inject || slot_flush == flush_list[slot_ch[IDX_W-1:0]]))
  else $error("rdm_chan: slot of channel %0d carries the wrong enable or marker", slot_ch);

  marker_port :
  assert property (inject_valid == (slot_valid && slot_inject) &&
                                (!inject_valid || inject_ch == slot_ch))
  else $error("rdm_chan: marker report does not match its slot");
`endif

endmodule

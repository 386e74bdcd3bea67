// Control unit at four channels with a free but legal host, channelizer, framer and output.
module rdm_ctrl_formal #(
    parameter int unsigned NUM_CH      = 4,
    parameter int unsigned RATE_BUDGET = 4,   // one 9,600 sym/s channel fills it
    parameter int unsigned POOL_WORDS  = 128  // eight pages, four of the smallest quotas
) (
    input logic clk,
    input logic rst_n,

    // host
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,

    // channelizer
    input logic        sample_valid,
    input logic        overrun,
    input logic        inject_valid,
    input logic [ 5:0] inject_ch,
    input logic        coef_ack,
    input logic [17:0] coef_rdata,

    // framer
    input logic        report_valid,
    input logic [ 5:0] report_ch,
    input logic [15:0] report_stamp,
    input logic        fade_onset,
    input logic [ 5:0] fade_ch,

    // output unit
    input logic                [9:0] held         [NUM_CH],
    input logic                      retire_valid,
    input logic                [5:0] retire_ch,
    input logic                      drop_valid,
    input logic                [5:0] drop_ch,
    input logic                      deliver_valid,
    input logic                [5:0] deliver_ch,
    input logic                      close_valid,
    input logic                [5:0] close_ch,
    input rdm_pkg::end_cause_e       close_cause,

    // shadow store clients: pwr, tim, frm
    input logic [2:0]      unit_req,
    input logic [2:0][5:0] unit_ch,
    input logic [2:0][3:0] unit_word,

    input logic [6:0] unit_overflow
);

  import rdm_pkg::*;

  localparam int unsigned IDX_W = $clog2(NUM_CH);

  // INTERFACES
  rdm_sched_if #(.NUM_CH(NUM_CH)) sched ();
  rdm_coef_if coef ();
  rdm_park_if #(.NUM_CH(NUM_CH)) park ();
  rdm_out_ctl_if #(.NUM_CH(NUM_CH)) outc ();
  rdm_frm_evt_if evt ();
  rdm_shadow_rd_if shadow_pwr ();
  rdm_shadow_rd_if shadow_tim ();
  rdm_shadow_rd_if shadow_frm ();
  rdm_overflow_if overflow ();

  assign {overflow.out_flag, overflow.dec_flag, overflow.frm_flag, overflow.ddet_flag, overflow.tim_flag,
          overflow.pwr_flag, overflow.chan_flag} = unit_overflow;

  assign sched.sample_valid = sample_valid;
  assign sched.overrun      = overrun;
  assign sched.inject_valid = inject_valid;
  assign sched.inject_ch    = inject_ch;
  assign coef.ack           = coef_ack;
  assign coef.rdata         = coef_rdata;
  assign park.report_valid  = report_valid;
  assign park.report_ch     = report_ch;
  assign park.report_stamp  = report_stamp;
  assign evt.fade_onset     = fade_onset;
  assign evt.fade_ch        = fade_ch;
  assign outc.retire_valid  = retire_valid;
  assign outc.retire_ch     = retire_ch;
  assign outc.drop_valid    = drop_valid;
  assign outc.drop_ch       = drop_ch;
  assign outc.deliver_valid = deliver_valid;
  assign outc.deliver_ch    = deliver_ch;
  assign outc.close_valid   = close_valid;
  assign outc.close_ch      = close_ch;
  assign outc.close_cause   = close_cause;
  assign shadow_pwr.req     = unit_req[0];
  assign shadow_pwr.ch      = unit_ch[0];
  assign shadow_pwr.word    = unit_word[0];
  assign shadow_tim.req     = unit_req[1];
  assign shadow_tim.ch      = unit_ch[1];
  assign shadow_tim.word    = unit_word[1];
  assign shadow_frm.req     = unit_req[2];
  assign shadow_frm.ch      = unit_ch[2];
  assign shadow_frm.word    = unit_word[2];

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_held
    assign outc.held[ch] = held[ch];
  end

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  rdm_ctrl #(
      .NUM_CH     (NUM_CH),
      .RATE_BUDGET(RATE_BUDGET),
      .POOL_WORDS (POOL_WORDS)
  ) u_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq),
      .sched     (sched),
      .coef      (coef),
      .park      (park),
      .outc      (outc),
      .evt       (evt),
      .shadow_pwr(shadow_pwr),
      .shadow_tim(shadow_tim),
      .shadow_frm(shadow_frm),
      .overflow  (overflow)
  );

  // RESET
  // Reset is held in the first cycle and released for the rest of the trace.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  env_reset :
  assume property (@(posedge clk) rst_n == started);

  // HOST
  logic        setup_q;
  logic        wait_q;
  logic        done_q;
  logic        pwrite_q;
  logic [15:0] paddr_q;
  logic [31:0] pwdata_q;
  logic [ 3:0] pstrb_q;
  logic        held_phase;

  always_ff @(posedge clk) begin
    setup_q  <= psel && !penable;
    wait_q   <= psel && penable && !pready;
    done_q   <= psel && penable && pready;
    pwrite_q <= pwrite;
    paddr_q  <= paddr;
    pwdata_q <= pwdata;
    pstrb_q  <= pstrb;
  end

  assign held_phase = setup_q || wait_q;

  env_enable_after_setup :
  assume property (@(posedge clk) !penable || (psel && held_phase && started));
  env_access_phase :
  assume property (@(posedge clk) !held_phase || (psel && penable));
  env_stable :
  assume property (@(posedge clk) !held_phase ||
                                           (pwrite == pwrite_q && paddr == paddr_q &&
                                            pwdata == pwdata_q && pstrb == pstrb_q));
  env_no_enable_after_done :
  assume property (@(posedge clk) !(done_q && penable));

  // CHANNELIZER
  // A marker issues only for a due channel, at least one cycle after it became due, and the
  // sweep of a sample ends before the next sample is accepted.
  logic [NUM_CH-1:0] due_q;
  logic              sample_q;
  logic [NUM_CH-1:0] inject_here;

  always_ff @(posedge clk) begin
    due_q    <= sched.inject_due;
    sample_q <= sample_valid;
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_inject
    assign inject_here[ch] = inject_valid && (inject_ch == 6'(ch));
  end

  env_sample_alone :
  assume property (@(posedge clk) !(sample_valid && (overrun || sample_q)));
  env_inject_due :
  assume property (@(posedge clk) !inject_valid ||
                                       (32'(inject_ch) < NUM_CH && (inject_here & sched.inject_due & due_q) != '0));
  env_sweep_done :
  assume property (@(posedge clk) !sample_valid || (sched.inject_due & ~inject_here) == '0);
  env_coef_ack :
  assume property (@(posedge clk) !coef_ack || coef.req);

  // FRAMER
  // A park stamp belongs to a sample already accepted, less than half a stamp wrap ago.
  logic [15:0] report_age;

  assign report_age = sched.sample_count[15:0] - report_stamp;

  env_report_ch :
  assume property (@(posedge clk) !report_valid || 32'(report_ch) < NUM_CH);
  env_report_stamp :
  assume property (@(posedge clk) !report_valid || (report_age != '0 && !report_age[15]));

  // OUTPUT
  // Only a marker that has issued can retire, once.
  logic [NUM_CH-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (inject_here[ch]) begin
          in_flight[ch] <= 1'b1;
        end else if (retire_valid && retire_ch == 6'(ch)) begin
          in_flight[ch] <= 1'b0;
        end
      end
    end
  end

  env_retire :
  assume property (@(posedge clk) !retire_valid ||
                               (32'(retire_ch) < NUM_CH && in_flight[retire_ch[IDX_W-1:0]]));

  // Induction helper: the output model and the sequencer agree on which markers are in flight.
  logic [NUM_CH-1:0] flight_state;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_flight
    assign flight_state[ch] = (u_ctrl.state[ch] == AP_IN_FLIGHT);
  end

  helper_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight == flight_state);

  // Induction helpers: the access sequence of the control unit follows the APB signals, a command
  // that passed its state check still finds the state that allowed it, and the byte carries of
  // the sample counter match its count.
  logic             command_phase;
  logic             command_write;
  logic [IDX_W-1:0] command_ch;
  logic             command_regs_ok;
  logic             command_state_ok;

  assign command_phase    = (u_ctrl.u_regs.apb_state inside {4'd5, 4'd6, 4'd7, 4'd8}) ||
                            (u_ctrl.u_regs.apb_state == 4'd9 && u_ctrl.u_regs.cmd_accept);
  assign command_write = pwrite && (paddr[15:2] == 14'h0005);
  assign command_ch = u_ctrl.u_regs.req_ch;
  assign command_regs_ok  = (u_ctrl.u_regs.apb_state == 4'd0) || !command_write ||
                            (u_ctrl.u_regs.req_ch == pwdata[IDX_W-1:0] && u_ctrl.u_regs.req_flush == pwdata[9]);
  // A FLUSH whose channel took its park report during the access may find any later state, and
  // is then refused.
  assign command_state_ok = !command_phase ||
                            (command_write && u_ctrl.u_regs.is_command_done && 32'(pwdata[5:0]) < NUM_CH &&
                             (pwdata[8] != pwdata[9]) &&
                             (u_ctrl.u_regs.overtaken ?
                                  (u_ctrl.u_regs.req_flush && !u_ctrl.u_regs.cmd_accept &&
                                   u_ctrl.u_apply_chk.start_state_q[command_ch] == AP_WAIT_IDLE) :
                                  ((u_ctrl.u_apply_chk.start_state_q[command_ch] == u_ctrl.state[command_ch]) &&
                                   ((u_ctrl.state[command_ch] == AP_IDLE) ||
                                    (u_ctrl.u_regs.req_flush && u_ctrl.state[command_ch] == AP_WAIT_IDLE)))));

  helper_apb_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                                     (u_ctrl.u_regs.apb_state != 4'd0) == (psel && penable && wait_q));
  helper_cmd_regs :
  assert property (@(posedge clk) disable iff (!rst_n) command_regs_ok &&
                                     (u_ctrl.u_regs.apb_state == 4'd0 ||
                                      u_ctrl.u_regs.is_command_done == (command_write && pstrb == 4'hF)));
  helper_cmd_state :
  assert property (@(posedge clk) disable iff (!rst_n) command_state_ok);
  helper_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
                                     u_ctrl.u_sample_count.carry ==
                                     {u_ctrl.sample_count[23:0] == 24'hFF_FFFF,
                                      u_ctrl.sample_count[15:0] == 16'hFFFF,
                                      u_ctrl.sample_count[7:0] == 8'hFF});
  helper_cmd_done :
  assert property (@(posedge clk) disable iff (!rst_n)
                                     (u_ctrl.u_regs.apb_state == 4'd0 || !command_write ||
                                      u_ctrl.u_regs.apb_state inside {4'd5, 4'd6, 4'd7, 4'd8, 4'd9}) &&
                                     (!u_ctrl.u_regs.cmd_accept || (u_ctrl.u_regs.apb_state == 4'd9 && command_write)) &&
                                     (u_ctrl.u_regs.apb_state != 4'd9 || !command_write ||
                                      u_ctrl.u_regs.cmd_accept == !u_ctrl.u_regs.done_error));

  // SHADOW CLIENTS
  env_unit_ch :
  assume property (@(posedge clk) 32'(unit_ch[0]) < NUM_CH && 32'(unit_ch[1]) < NUM_CH &&
                                32'(unit_ch[2]) < NUM_CH);

endmodule

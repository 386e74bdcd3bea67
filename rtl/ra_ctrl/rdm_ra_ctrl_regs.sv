// APB register block of the random-access control unit: decode, access sequence and interrupt.
module rdm_ra_ctrl_regs #(
    parameter  int unsigned NUM_CAR    = 4,
    parameter  int unsigned RA_BANKS   = 4,
    parameter  int unsigned POOL_PAGES = 128,
    localparam int unsigned IDX_W      = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    // verilator lint_off UNUSEDSIGNAL
    input  logic            [15:0] paddr,    // bits [1:0] are ignored
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [31:0] pwdata,
    input  logic            [ 3:0] pstrb,
    output logic            [31:0] prdata,
    output logic                   pready,
    output logic                   pslverr,
    output logic                   irq,
           rdm_coef_if.host        coef,

    // shadow store
    output logic             shadow_wr_en,
    output logic [IDX_W-1:0] shadow_car,
    output logic [      2:0] shadow_word,
    output logic [     31:0] shadow_wdata,
    input  logic [     31:0] shadow_rdata,

    // carrier status
    input rdm_ra_ctrl_pkg::ra_apply_state_e state[NUM_CAR],
    input rdm_ra_pkg::ra_cfg_t active[NUM_CAR],
    input logic [NUM_CAR-1:0] marker,
    input logic [NUM_CAR-1:0] collecting,
    input logic [NUM_CAR-1:0] busy,
    input logic [rdm_ra_ctrl_pkg::PAGE_CNT_W-1:0] in_force[NUM_CAR],
    input logic [rdm_ra_ctrl_pkg::PAGE_CNT_W-1:0] held[NUM_CAR],
    input logic [rdm_ra_ctrl_pkg::BOUND_W-1:0] active_bound[NUM_CAR],
    input rdm_ra_ctrl_pkg::ra_reg_last_frame_t last_frame[NUM_CAR],
    input rdm_ra_ctrl_pkg::ra_reg_last_counts_t last_counts[NUM_CAR],
    input logic [31:0] counts[NUM_CAR][rdm_ra_ctrl_pkg::NUM_COUNTERS],
    input logic [rdm_ra_pkg::RA_BANKS_MAX-1:0] bank_locked,
    input logic [31:0] sample_count,
    input logic [rdm_ra_ctrl_pkg::PAGE_CNT_W-1:0] pages_used,

    // counter clears, in the first cycle of the access phase
    output logic                                             clear_valid,
    output logic [                                IDX_W-1:0] clear_car,
    output logic [$clog2(rdm_ra_ctrl_pkg::NUM_COUNTERS)-1:0] clear_index,

    // admission
    output logic             admit_start,
    output logic [IDX_W-1:0] admit_car,
    output logic             admit_flush,
    input  logic             admit_done,
    input  logic             admit_ok,

    // accepted command, in the cycle PREADY is high
    output logic             cmd_valid,
    output logic [IDX_W-1:0] cmd_car,
    output logic             cmd_flush,

    // interrupt causes
    input logic frame_done_event,
    input logic burst_drop_event,
    input logic frame_drop_event,
    input logic overrun_event,
    input logic internal_event,
    input logic saturation_event
);

  import rdm_pkg::*;
  import rdm_ra_pkg::*;
  import rdm_ra_ctrl_pkg::*;

  localparam int unsigned INDEX_W = $clog2(NUM_COUNTERS);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_COEF,
    ST_ADMIT,
    ST_DONE
  } apb_state_e;

  apb_state_e                apb_state;
  logic                      access;
  logic       [RA_IRQ_W-1:0] irq_status;
  logic       [RA_IRQ_W-1:0] irq_enable;
  logic       [        31:0] overrun_count;

  assign access = psel && penable && (apb_state == ST_IDLE);

  // SETUP PHASE
  // The request is taken in the setup phase, in which APB already holds it stable, so that the
  // first access cycle decodes registers and not ports that arrive late in the cycle.
  logic [15:0] setup_addr;
  logic        setup_write;
  logic [31:0] setup_wdata;
  logic [ 3:0] setup_strb;

  always_ff @(posedge clk) begin
    if (psel && !penable) begin
      setup_addr  <= paddr;
      setup_write <= pwrite;
      setup_wdata <= pwdata;
      setup_strb  <= pstrb;
    end
  end

  // ADDRESS DECODE
  typedef struct packed {
    logic [10:0] upper;
    logic [2:0]  word;
    logic [1:0]  byte_offset;
  } global_addr_t;

  typedef struct packed {
    logic [3:0]           area;
    logic [RA_BANK_W-1:0] bank;
    logic [FIR_TAP_W-1:0] tap;
    logic [1:0]           byte_offset;
  } coef_addr_t;

  typedef struct packed {
    logic [5:0]            area;
    logic [CAR_W-1:0]      car;
    logic [CAR_WORD_W-1:0] word;
    logic [1:0]            byte_offset;
  } car_addr_t;

  localparam logic [3:0] COEF_AREA = 4'h1;
  localparam logic [5:0] CAR_AREA = 6'b01_0000;

  typedef enum logic [2:0] {
    AREA_NONE,
    AREA_GLOBAL,
    AREA_COEF,
    AREA_SHADOW,
    AREA_CARRIER
  } area_e;

  // verilator lint_off UNUSEDSIGNAL
  global_addr_t                  global_addr;  // byte offsets are ignored
  coef_addr_t                    coef_addr;
  car_addr_t                     car_addr;
  // verilator lint_on UNUSEDSIGNAL
  area_e                         area;
  logic         [           2:0] global_word;
  logic         [CAR_WORD_W-1:0] car_word;
  logic         [     IDX_W-1:0] car_idx;
  logic                          is_counter;
  logic         [   INDEX_W-1:0] counter_index;

  assign global_addr = setup_addr;
  assign coef_addr = setup_addr;
  assign car_addr = setup_addr;
  assign global_word = global_addr.word;
  assign car_word = car_addr.word;
  assign car_idx = (NUM_CAR > 1) ? IDX_W'(car_addr.car) : '0;
  assign is_counter    = (car_word >= RC_FIRST_COUNTER) &&
                         (car_word < RC_FIRST_COUNTER + CAR_WORD_W'(NUM_COUNTERS));
  assign counter_index = INDEX_W'(car_word - RC_FIRST_COUNTER);

  always_comb begin
    area = AREA_NONE;
    if (global_addr.upper == '0) begin
      area = AREA_GLOBAL;
    end else if (coef_addr.area == COEF_AREA && 32'(coef_addr.bank) < RA_BANKS) begin
      area = AREA_COEF;
    end else if (car_addr.area == CAR_AREA && 32'(car_addr.car) < NUM_CAR) begin
      if (car_word < CAR_WORD_W'(RA_SHADOW_WORDS)) begin
        area = AREA_SHADOW;
      end else if (car_word >= RC_STATE && car_word <= RC_BOUND) begin
        area = AREA_CARRIER;
      end
    end
  end

  // COMMAND WORD
  // verilator lint_off UNUSEDSIGNAL
  ra_reg_command_t             command;  // reserved bits are ignored
  // verilator lint_on UNUSEDSIGNAL
  logic            [IDX_W-1:0] cmd_idx;

  assign command = setup_wdata;
  assign cmd_idx = (NUM_CAR > 1) ? IDX_W'(command.car) : '0;

  // CARRIER SELECT
  // Selected by compare rather than by index, so that no read passes the end of an array whose
  // size is not a power of two.
  ra_apply_state_e                      sel_state;
  ra_apply_state_e                      sel_cmd_state;
  logic                                 sel_marker;
  logic                                 sel_enable;
  rate_e                                sel_rate;
  logic                [ RA_BANK_W-1:0] sel_bank;
  logic                                 sel_collecting;
  logic                                 sel_busy;
  logic                [PAGE_CNT_W-1:0] sel_in_force;
  logic                [PAGE_CNT_W-1:0] sel_held;
  logic                [   BOUND_W-1:0] sel_bound;
  ra_reg_last_frame_t                   sel_last_frame;
  ra_reg_last_counts_t                  sel_last_counts;

  always_comb begin
    sel_state       = RAP_IDLE;
    sel_cmd_state   = RAP_IDLE;
    sel_marker      = 1'b0;
    sel_enable      = 1'b0;
    sel_rate        = RATE_2400;
    sel_bank        = '0;
    sel_collecting  = 1'b0;
    sel_busy        = 1'b0;
    sel_in_force    = '0;
    sel_held        = '0;
    sel_bound       = '0;
    sel_last_frame  = '0;
    sel_last_counts = '0;
    for (int car = 0; car < NUM_CAR; car++) begin
      if (car_idx == IDX_W'(car)) begin
        sel_state       = state[car];
        sel_marker      = marker[car];
        sel_enable      = active[car].enable;
        sel_rate        = active[car].rate;
        sel_bank        = active[car].bank;
        sel_collecting  = collecting[car];
        sel_busy        = busy[car];
        sel_in_force    = in_force[car];
        sel_held        = held[car];
        sel_bound       = active_bound[car];
        sel_last_frame  = last_frame[car];
        sel_last_counts = last_counts[car];
      end
      if (cmd_idx == IDX_W'(car)) begin
        sel_cmd_state = state[car];
      end
    end
  end

  // ACCESS CHECKS
  logic is_command;
  logic read_only;
  logic refused;
  logic cmd_refused_now;

  assign is_command = (area == AREA_GLOBAL) && (global_word == RG_COMMAND) && setup_write;

  always_comb begin
    read_only = 1'b0;
    if (area == AREA_GLOBAL) begin
      read_only = global_word inside {RG_ID, RG_BUILD, RG_SAMPLE_COUNT, RG_PAGES_USED};
    end else if (area == AREA_CARRIER) begin
      read_only = !is_counter;
    end
  end

  always_comb begin
    refused = 1'b0;
    if (area == AREA_NONE) begin
      refused = 1'b1;
    end else if (setup_write) begin
      if (setup_strb != 4'hF || read_only) begin
        refused = 1'b1;
      end else if (area == AREA_SHADOW && sel_state == RAP_PENDING) begin
        refused = 1'b1;
      end else if (area == AREA_COEF && bank_locked[coef_addr.bank]) begin
        refused = 1'b1;
      end
    end
  end

  always_comb begin
    cmd_refused_now = 1'b0;
    if (32'(command.car) >= NUM_CAR || command.commit == command.flush) begin
      cmd_refused_now = 1'b1;
    end else if (command.commit && sel_cmd_state != RAP_IDLE) begin
      cmd_refused_now = 1'b1;
    end
  end

  // WRITES IN THE FIRST ACCESS CYCLE
  logic write_now;
  logic global_write;

  assign write_now    = access && !refused && setup_write;
  assign global_write = write_now && (area == AREA_GLOBAL);

  assign shadow_wr_en = write_now && (area == AREA_SHADOW);
  assign shadow_car   = car_idx;
  assign shadow_word  = car_word[2:0];
  assign shadow_wdata = setup_wdata;

  assign clear_valid = write_now && (area == AREA_CARRIER) && is_counter;
  assign clear_car   = car_idx;
  assign clear_index = counter_index;

  // COUNTER READS
  // The counters add an event a cycle after it reaches control, so a read takes the count in the
  // second cycle of its access phase, where it holds exactly the events from before the first.
  // PRDATA then comes from the counter through a select registered in the first cycle.
  logic               is_counter_read;
  logic               is_overrun_read;
  logic               done_counter;  // PREADY of a counter read
  logic               done_overrun;
  logic [  IDX_W-1:0] read_car;
  logic [INDEX_W-1:0] read_index;
  logic [       31:0] read_count;

  assign is_counter_read = !refused && !setup_write && (area == AREA_CARRIER) && is_counter;
  assign is_overrun_read = !refused && !setup_write && (area == AREA_GLOBAL) &&
                           (global_word == RG_OVERRUN_COUNT);

  always_ff @(posedge clk) begin
    if (access) begin
      read_car   <= car_idx;
      read_index <= counter_index;
    end
  end

  always_comb begin
    read_count = '0;
    for (int car = 0; car < NUM_CAR; car++) begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (read_car == IDX_W'(car) && read_index == INDEX_W'(index)) begin
          read_count = counts[car][index];
        end
      end
    end
  end

  // REQUEST REGISTERS
  logic                 req_write;
  // verilator lint_off UNUSEDSIGNAL
  logic [         31:0] req_wdata;  // a tap has 18 bits
  // verilator lint_on UNUSEDSIGNAL
  logic [RA_BANK_W-1:0] req_bank;
  logic [FIR_TAP_W-1:0] req_tap;
  logic [    IDX_W-1:0] req_car;
  logic                 req_flush;
  logic                 req_command;
  logic                 cmd_accept;
  logic                 done_error;
  logic [         31:0] done_rdata;

  always_ff @(posedge clk) begin
    if (access) begin
      req_write <= setup_write;
      req_wdata <= setup_wdata;
      req_bank  <= coef_addr.bank;
      req_tap   <= coef_addr.tap;
      req_car   <= cmd_idx;
      req_flush <= command.flush;
    end
  end

  assign admit_start = access && !refused && is_command && !cmd_refused_now;
  assign admit_car   = cmd_idx;
  assign admit_flush = command.flush;

  assign coef.req   = (apb_state == ST_COEF);
  assign coef.write = req_write;
  assign coef.bank  = BANK_W'(req_bank);
  assign coef.tap   = req_tap;
  assign coef.wdata = req_wdata[COEF_W-1:0];

  // APB SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_state    <= ST_IDLE;
      req_command  <= 1'b0;
      cmd_accept   <= 1'b0;
      done_error   <= 1'b0;
      done_rdata   <= '0;
      done_counter <= 1'b0;
      done_overrun <= 1'b0;
    end else begin
      case (apb_state)
        ST_IDLE: begin
          cmd_accept   <= 1'b0;
          done_counter <= access && is_counter_read;
          done_overrun <= access && is_overrun_read;
          if (access) begin
            req_command <= is_command && !refused;
            done_error  <= refused;
            done_rdata  <= '0;
            if (refused) begin
              apb_state <= ST_DONE;
            end else if (is_command) begin
              done_error <= cmd_refused_now;
              apb_state  <= cmd_refused_now ? ST_DONE : ST_ADMIT;
            end else if (area == AREA_COEF) begin
              apb_state <= ST_COEF;
            end else begin
              done_rdata <= setup_write ? '0 : register_value();
              apb_state  <= ST_DONE;
            end
          end
        end

        ST_COEF: begin
          if (coef.ack) begin
            done_rdata <= req_write ? '0 : 32'(coef.rdata);
            apb_state  <= ST_DONE;
          end
        end

        ST_ADMIT: begin
          if (admit_done) begin
            cmd_accept <= admit_ok;
            done_error <= !admit_ok;
            apb_state  <= ST_DONE;
          end
        end

        default: begin
          cmd_accept   <= 1'b0;
          done_counter <= 1'b0;
          done_overrun <= 1'b0;
          apb_state    <= ST_IDLE;
        end
      endcase
    end
  end

  assign pready  = (apb_state == ST_DONE);
  assign pslverr = pready && done_error;

  always_comb begin
    prdata = '0;
    if (done_counter) begin
      prdata = read_count;
    end else if (done_overrun) begin
      prdata = overrun_count;
    end else if (pready) begin
      prdata = done_rdata;
    end
  end

  assign cmd_valid = pready && cmd_accept;
  assign cmd_car   = req_car;
  assign cmd_flush = req_flush;

  // REGISTER READ DATA
  function automatic logic [31:0] register_value();
    logic [31:0] value;
    ra_reg_build_t build;
    ra_reg_state_t status;
    ra_reg_quota_t quota;
    value             = '0;
    build.pool_pages  = 16'(POOL_PAGES);
    build.banks       = 8'(RA_BANKS);
    build.carriers    = 8'(NUM_CAR);
    status            = '0;
    status.state      = sel_state;
    status.marker     = sel_marker;
    status.enable     = sel_enable;
    status.rate       = sel_rate;
    status.bank       = sel_bank;
    status.collecting = sel_collecting;
    status.in_sic     = sel_busy;
    quota             = '0;
    quota.quota       = sel_in_force;
    quota.held        = sel_held;
    if (area == AREA_GLOBAL) begin
      case (global_word)
        RG_ID:           value = RA_ID;
        RG_BUILD:        value = build;
        RG_IRQ_STATUS:   value = 32'(irq_status);
        RG_IRQ_ENABLE:   value = 32'(irq_enable);
        RG_SAMPLE_COUNT: value = sample_count;
        RG_PAGES_USED:   value = 32'(pages_used);
        default:         value = '0;  // OVERRUN_COUNT is read from the counter
      endcase
    end else if (area == AREA_SHADOW) begin
      value = shadow_rdata;
    end else if (!is_counter) begin
      case (car_word)
        RC_STATE:       value = status;
        RC_QUOTA:       value = quota;
        RC_LAST_FRAME:  value = sel_last_frame;
        RC_LAST_COUNTS: value = sel_last_counts;
        RC_BOUND:       value = 32'(sel_bound);
        default:        value = '0;
      endcase
    end
    return value;
  endfunction

  // INTERRUPT
  logic [RA_IRQ_W-1:0] irq_set;
  logic [RA_IRQ_W-1:0] irq_clear;
  logic [RA_IRQ_W-1:0] irq_status_next;
  logic [RA_IRQ_W-1:0] irq_enable_next;
  logic                refuse_event;

  assign refuse_event = pready && req_command && done_error;
  assign irq_clear = (global_write && global_word == RG_IRQ_STATUS) ? setup_wdata[RA_IRQ_W-1:0] : '0;
  assign irq_status_next = (irq_status & ~irq_clear) | irq_set;
  assign irq_enable_next = (global_write && global_word == RG_IRQ_ENABLE) ?
                           setup_wdata[RA_IRQ_W-1:0] : irq_enable;

  always_comb begin
    irq_set                           = '0;
    irq_set[RA_IRQ_FRAME_DONE]        = frame_done_event;
    irq_set[RA_IRQ_COMMIT_REFUSED]    = refuse_event;
    irq_set[RA_IRQ_BURST_DROPPED]     = burst_drop_event;
    irq_set[RA_IRQ_FRAME_DROPPED]     = frame_drop_event;
    irq_set[RA_IRQ_INPUT_OVERRUN]     = overrun_event;
    irq_set[RA_IRQ_INTERNAL_OVERFLOW] = internal_event;
    irq_set[RA_IRQ_SATURATION]        = saturation_event;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq        <= (irq_status_next & irq_enable_next) != '0;
    end
  end

  // OVERRUN COUNT
  rdm_ra_ctrl_counter #(
      .INC_W(1)
  ) u_overrun_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(global_write && global_word == RG_OVERRUN_COUNT),
      .step (overrun_event),
      .count(overrun_count)
  );

endmodule

// APB register block of the control unit: decode, access sequence, set checks and the interrupt.
module rdm_ctrl_regs #(
    parameter  int unsigned NUM_CH      = 48,
    parameter  int unsigned RATE_BUDGET = 96,
    parameter  int unsigned POOL_WORDS  = 8192,
    parameter  int unsigned PAGE_CNT_W  = 10,
    localparam int unsigned IDX_W       = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                [15:0] paddr,    // bits [1:0] are ignored
    // verilator lint_on UNUSEDSIGNAL
    input  logic                [31:0] pwdata,
    input  logic                [ 3:0] pstrb,
    output logic                [31:0] prdata,
    output logic                       pready,
    output logic                       pslverr,
    output logic                       irq,
           rdm_coef_if.host            coef,
           rdm_ctrl_reg_if.regs        core
);

  import rdm_pkg::*;

  localparam int unsigned POOL_PAGES = POOL_WORDS / PAGE_WORDS;
  localparam logic [31:0] BLOCK_ID = 32'h5244_4D01;

  // GLOBAL REGISTER WORDS
  localparam logic [3:0] REG_ID = 4'h0;
  localparam logic [3:0] REG_BUILD = 4'h1;
  localparam logic [3:0] REG_IRQ_STATUS = 4'h2;
  localparam logic [3:0] REG_IRQ_ENABLE = 4'h3;
  localparam logic [3:0] REG_SAMPLES = 4'h4;
  localparam logic [3:0] REG_COMMAND = 4'h5;
  localparam logic [3:0] REG_RATE_USED = 4'h6;
  localparam logic [3:0] REG_PAGES_USED = 4'h7;
  localparam logic [3:0] REG_DROPS = 4'h8;
  localparam logic [3:0] REG_OVERRUNS = 4'h9;
  localparam logic [3:0] REG_BUSY_LO = 4'hA;
  localparam logic [3:0] REG_BUSY_HI = 4'hB;

  // CHANNEL REGISTER WORDS
  localparam logic [4:0] CH_STATE = 5'h10;
  localparam logic [4:0] CH_RESTART = 5'h11;
  localparam logic [4:0] CH_COMMIT = 5'h12;
  localparam logic [4:0] CH_PARK = 5'h13;
  localparam logic [4:0] CH_QUOTA = 5'h14;
  localparam logic [4:0] CH_BURSTS = 5'h15;
  localparam logic [4:0] CH_FALSE_ALARM = 5'h16;
  localparam logic [4:0] CH_FADES = 5'h17;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SHADOW,
    ST_COEF,
    ST_COUNT,
    ST_STAMP,
    ST_CMD_READ,
    ST_CMD_SHAPE,
    ST_CMD_QUOTA,
    ST_CMD_SCAN,
    ST_DONE
  } apb_state_e;

  // CONTROL STATE
  apb_state_e             apb_state;
  logic                   access;
  logic       [IRQ_W-1:0] irq_status;
  logic       [IRQ_W-1:0] irq_enable;
  logic       [     31:0] drop_count;
  logic       [     31:0] overrun_count;

  assign access = psel && penable && (apb_state == ST_IDLE);

  // ADDRESS DECODE
  typedef struct packed {
    logic [9:0] upper;
    logic [3:0] word;
    logic [1:0] byte_offset;
  } global_addr_t;

  typedef struct packed {
    logic [2:0]      area;
    logic [CH_W-1:0] ch;
    logic [4:0]      word;
    logic [1:0]      byte_offset;
  } channel_addr_t;

  // The coefficient window is 1 KiB blocks 4 to 11, one block a bank.
  typedef struct packed {
    logic [1:0]           upper;
    logic [3:0]           block;
    logic [FIR_TAP_W-1:0] tap;
    logic [1:0]           byte_offset;
  } coef_addr_t;

  localparam logic [2:0] CHANNEL_AREA = 3'b010;
  localparam logic [3:0] COEF_FIRST_BLOCK = 4'd4;
  localparam logic [3:0] COEF_LAST_BLOCK = 4'd11;

  typedef enum logic [2:0] {
    AREA_NONE,
    AREA_GLOBAL,
    AREA_COEF,
    AREA_SHADOW,
    AREA_CHANNEL
  } area_e;

  // verilator lint_off UNUSEDSIGNAL
  global_addr_t                  global_addr;  // byte offsets are ignored
  channel_addr_t                 channel_addr;
  coef_addr_t                    coef_addr;
  // verilator lint_on UNUSEDSIGNAL
  area_e                         area;
  logic          [          3:0] global_word;
  logic          [          4:0] channel_word;
  logic          [          5:0] channel_num;
  logic          [    IDX_W-1:0] channel_idx;
  logic          [   BANK_W-1:0] coef_bank;
  logic          [FIR_TAP_W-1:0] coef_tap;

  assign global_addr  = paddr;
  assign channel_addr = paddr;
  assign global_word  = global_addr.word;
  assign channel_word = channel_addr.word;
  assign channel_num  = channel_addr.ch;
  assign channel_idx  = channel_num[IDX_W-1:0];
  assign coef_addr    = paddr;
  assign coef_bank    = BANK_W'(coef_addr.block - COEF_FIRST_BLOCK);
  assign coef_tap     = coef_addr.tap;

  always_comb begin
    area = AREA_NONE;
    if (global_addr.upper == '0 && global_word <= REG_BUSY_HI) begin
      area = AREA_GLOBAL;
    end else if (coef_addr.upper == '0 && coef_addr.block >= COEF_FIRST_BLOCK
                 && coef_addr.block <= COEF_LAST_BLOCK) begin
      area = AREA_COEF;
    end else if (channel_addr.area == CHANNEL_AREA && 32'(channel_num) < NUM_CH) begin
      if (channel_word < 5'(SHADOW_WORDS - 4)) begin
        area = AREA_SHADOW;
      end else if (channel_word >= CH_STATE && channel_word <= CH_FADES) begin
        area = AREA_CHANNEL;
      end
    end
  end

  // ACCESS CHECKS
  logic write_ok_strobe;
  logic read_only;
  logic refused;
  logic is_command;
  logic cmd_commit;
  logic cmd_flush;
  // verilator lint_off UNUSEDSIGNAL
  reg_command_t command;  // reserved bits are ignored
  // verilator lint_on UNUSEDSIGNAL
  logic [CH_W-1:0] cmd_channel;
  logic cmd_refused_now;
  logic is_counter;

  assign write_ok_strobe = (pstrb == 4'hF);
  assign is_command = (area == AREA_GLOBAL) && (global_word == REG_COMMAND) && pwrite;
  assign command = pwdata;
  assign cmd_channel = command.ch;
  assign cmd_commit = command.commit;
  assign cmd_flush = command.flush;
  assign is_counter      = (area == AREA_CHANNEL) && (channel_word inside {CH_BURSTS, CH_FALSE_ALARM, CH_FADES});

  always_comb begin
    read_only = 1'b0;
    if (area == AREA_GLOBAL) begin
      read_only = !(global_word inside {REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_COMMAND, REG_DROPS, REG_OVERRUNS});
    end else if (area == AREA_CHANNEL) begin
      read_only = !is_counter;
    end
  end

  // Refused at once: everything but admission, which needs the shadow words and the scan.
  always_comb begin
    cmd_refused_now = 1'b0;
    if (32'(cmd_channel) >= NUM_CH || cmd_commit == cmd_flush) begin
      cmd_refused_now = 1'b1;
    end else if (cmd_commit && core.state[cmd_channel[IDX_W-1:0]] != AP_IDLE) begin
      cmd_refused_now = 1'b1;
    end else if (cmd_flush && !(core.state[cmd_channel[IDX_W-1:0]] inside {AP_IDLE, AP_WAIT_IDLE})) begin
      cmd_refused_now = 1'b1;
    end
  end

  always_comb begin
    refused = 1'b0;
    if (area == AREA_NONE) begin
      refused = 1'b1;
    end else if (pwrite) begin
      if (!write_ok_strobe || read_only) begin
        refused = 1'b1;
      end else if (area == AREA_SHADOW && core.state[channel_idx] != AP_IDLE) begin
        refused = 1'b1;
      end else if (area == AREA_COEF && core.bank_locked[coef_bank]) begin
        refused = 1'b1;
      end
    end
  end

  // REQUEST REGISTERS
  logic                 req_write;
  logic [         31:0] req_wdata;
  logic [    IDX_W-1:0] req_ch;
  logic [          3:0] req_word;
  logic [   BANK_W-1:0] req_bank;
  logic [FIR_TAP_W-1:0] req_tap;
  logic                 req_flush;
  logic [          1:0] wait_count;
  logic                 done_error;
  logic [         31:0] done_rdata;

  always_ff @(posedge clk) begin
    if (access) begin
      req_write <= pwrite;
      req_wdata <= pwdata;
      req_ch    <= (area == AREA_GLOBAL) ? cmd_channel[IDX_W-1:0] : channel_idx;
      req_word  <= channel_word[3:0];
      req_bank  <= coef_bank;
      req_tap   <= coef_tap;
      req_flush <= cmd_flush;
    end
  end

  // HOST PORTS OF THE REST OF CONTROL
  logic        host_req;
  logic [ 3:0] host_word;
  logic        host_gnt;
  logic        host_rvalid;
  logic [31:0] host_rdata;
  logic [ 2:0] cmd_issued;
  logic [ 2:0] cmd_returned;
  logic [31:0] cmd_words    [6];  // DET_THR, FADE_THR, TIMING, SHAPE, SYNC_CFG, POST_CFG
  logic        count_op;
  logic [ 1:0] count_bank;
  logic        stamp_read;
  logic        shadow_write;

  assign count_op = access && !refused && is_counter;
  assign count_bank = 2'(channel_word - CH_BURSTS);
  assign stamp_read   = access && !refused && !pwrite && (area == AREA_CHANNEL) &&
                        (channel_word inside {CH_RESTART, CH_COMMIT, CH_PARK});
  assign host_gnt = core.host_gnt;
  assign host_rvalid = core.host_rvalid;
  assign host_rdata = core.host_rdata;
  assign shadow_write = (apb_state == ST_SHADOW) && req_write && host_gnt;

  always_comb begin
    host_req  = 1'b0;
    host_word = req_word;
    if (apb_state == ST_SHADOW) begin
      host_req = 1'b1;
    end else if (apb_state == ST_CMD_READ && cmd_issued != 3'd6) begin
      host_req  = 1'b1;
      host_word = 4'(SH_DET_THR) + 4'(cmd_issued);
    end
  end

  assign core.host_req    = host_req;
  assign core.host_write  = req_write && (apb_state == ST_SHADOW);
  assign core.host_ch     = req_ch;
  assign core.host_word   = host_word;
  assign core.host_wdata  = req_wdata;
  assign core.ctrl_write  = shadow_write && (req_word == 4'(SH_CTRL));
  assign core.freq_write  = shadow_write && (req_word == 4'(SH_FREQ));
  assign core.stamp_read  = stamp_read;
  assign core.stamp_ch    = channel_idx;
  assign core.stamp_sel   = 2'(channel_word - CH_RESTART);
  assign core.count_clear = pwrite;
  assign core.count_ch    = channel_idx;

  for (genvar bank = 0; bank < 3; bank++) begin : g_count_op
    assign core.count_op[bank] = count_op && (count_bank == 2'(bank));
  end

  assign coef.req   = (apb_state == ST_COEF);
  assign coef.write = req_write;
  assign coef.bank  = req_bank;
  assign coef.tap   = req_tap;
  assign coef.wdata = req_wdata[COEF_W-1:0];

  // SET CHECKS AND QUOTA
  // verilator lint_off UNUSEDSIGNAL
  sh_timing_t                    cmd_timing;  // the checks need the fields below only
  sh_shape_t                     cmd_shape;
  sh_sync_cfg_t                  cmd_sync;
  sh_post_cfg_t                  cmd_post;
  // verilator lint_on UNUSEDSIGNAL
  logic         [           4:0] rows;
  logic         [           4:0] cols;
  logic         [           5:0] max_blocks;
  logic         [           5:0] sync_len;
  logic         [           5:0] post_len;
  logic         [           2:0] post_win;
  logic         [          11:0] fade_limit;
  logic         [           2:0] acq_step;
  logic         [           7:0] n_track;
  logic         [           9:0] n_max;
  logic         [           5:0] fade_step;
  logic         [           9:0] cells;  // R·C
  logic         [          12:0] payload;  // MAX_BLOCKS·(R·C − 2), symbols
  logic                          set_ok;
  logic                          cand_enable;
  rate_e                         cand_rate;
  logic         [           2:0] cand_units;
  logic         [PAGE_CNT_W-1:0] cand_quota;

  assign cand_enable = core.pend_en[req_ch];
  assign cand_rate   = core.pend_rate[req_ch];
  assign cmd_timing  = cmd_words[SH_TIMING-SH_DET_THR];
  assign cmd_shape   = cmd_words[SH_SHAPE-SH_DET_THR];
  assign cmd_sync    = cmd_words[SH_SYNC_CFG-SH_DET_THR];
  assign cmd_post    = cmd_words[SH_POST_CFG-SH_DET_THR];
  assign rows        = cmd_shape.rows;
  assign cols        = cmd_shape.cols;
  assign max_blocks  = cmd_shape.max_blocks;
  assign sync_len    = cmd_sync.sync_len;
  assign post_len    = cmd_post.post_len;
  assign post_win    = cmd_post.post_win;
  assign fade_limit  = cmd_post.fade_limit;
  assign acq_step    = cmd_timing.acq_step;
  assign n_track     = cmd_timing.n_track;
  assign n_max       = cmd_timing.n_max;
  assign fade_step   = cmd_timing.fade_step;

  always_ff @(posedge clk) begin
    if (apb_state == ST_CMD_SHAPE) begin
      cells <= 10'(rows) * 10'(cols);
      set_ok <= (cand_rate != 2'd3) &&
                (rows >= 5'd1) && (rows <= 5'd16) && (cols >= 5'd1) && (cols <= 5'd16) &&
                (sync_len >= 6'd8) && (sync_len <= 6'd32) &&
                (post_len >= 6'd8) && (post_len <= 6'd32) && (post_win <= 3'(POST_WIN_MAX)) &&
                (max_blocks >= 6'd1) && (max_blocks <= 6'(MAX_BLOCKS_MAX)) &&
                (acq_step >= 3'd1) && (acq_step <= 3'd4) && (n_track != '0) &&
                (n_max >= 10'(n_track)) && (fade_step != '0) && (fade_limit != '0) &&
                (cmd_words[1] <= cmd_words[0]);
    end
    if (apb_state == ST_CMD_QUOTA && wait_count == 2'd0) begin
      payload <= 13'(max_blocks) * 13'(cells - 10'd2);
      set_ok  <= set_ok && (cells >= 10'd16) && (cells >= 10'(post_len) + 10'(post_win));
    end
  end

  logic [13:0] pool_words_needed;

  assign pool_words_needed = 14'd1 + 14'((payload + 13'd15) >> 4);

  always_ff @(posedge clk) begin
    if (apb_state == ST_CMD_QUOTA && wait_count == 2'd1) begin
      cand_quota <= cand_enable ? PAGE_CNT_W'(((pool_words_needed + 14'd15) >> 4) + 14'd1) : '0;
      cand_units <= cand_enable ? 3'(rate_units(cand_rate)) : 3'd0;
    end
  end

  assign core.cand_start = (apb_state == ST_CMD_QUOTA) && (wait_count == 2'd2);
  assign core.cand_units = cand_units;
  assign core.cand_quota = cand_quota;

  // COUNTER READ DATA
  logic [31:0] count_value;

  always_comb begin
    case (req_word)
      4'(CH_BURSTS):      count_value = core.count_rdata[0];
      4'(CH_FALSE_ALARM): count_value = core.count_rdata[1];
      default:            count_value = core.count_rdata[2];
    endcase
  end

  // OVERTAKING PARK REPORT
  // A park report is taken whenever its channel waits for it. One that is
  // taken before a FLUSH of its channel completes moves the channel on, so the
  // flush is refused as the state check at completion would refuse it.
  logic overtaken;
  logic report_here;
  logic set_admitted;

  assign report_here  = core.report_taken && (core.report_ch == req_ch);
  assign set_admitted = core.cand_ok && (set_ok || !cand_enable);

  // In the first access cycle the request registers still hold the previous
  // access, so the report is compared with the channel field of PWDATA.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overtaken <= 1'b0;
    end else if (access) begin
      overtaken <= core.report_taken && (core.report_ch == cmd_channel[IDX_W-1:0]);
    end else if (report_here) begin
      overtaken <= 1'b1;
    end
  end

  // APB SEQUENCE
  logic cmd_accept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_state    <= ST_IDLE;
      wait_count   <= '0;
      cmd_issued   <= '0;
      cmd_returned <= '0;
      cmd_accept   <= 1'b0;
      done_error   <= 1'b0;
      done_rdata   <= '0;
    end else begin
      case (apb_state)
        ST_IDLE: begin
          cmd_accept <= 1'b0;
          wait_count <= '0;
          if (access) begin
            done_error <= refused;
            done_rdata <= '0;
            if (refused) begin
              apb_state <= ST_DONE;
            end else if (is_command) begin
              done_error   <= cmd_refused_now;
              cmd_issued   <= '0;
              cmd_returned <= '0;
              if (cmd_refused_now) begin
                apb_state <= ST_DONE;
              end else if (core.pend_en[cmd_channel[IDX_W-1:0]]) begin
                apb_state <= ST_CMD_READ;
              end else begin
                apb_state <= ST_CMD_QUOTA;
              end
            end else if (area == AREA_SHADOW) begin
              apb_state <= ST_SHADOW;
            end else if (area == AREA_COEF) begin
              apb_state <= ST_COEF;
            end else if (is_counter) begin
              apb_state <= ST_COUNT;
            end else if (stamp_read) begin
              apb_state <= ST_STAMP;
            end else begin
              done_rdata <= register_value();
              apb_state  <= ST_DONE;
            end
          end
        end

        ST_SHADOW: begin
          if (host_gnt && req_write) begin
            apb_state <= ST_DONE;
          end else if (host_rvalid) begin
            done_rdata <= host_rdata;
            apb_state  <= ST_DONE;
          end
        end

        ST_COEF: begin
          if (coef.ack) begin
            done_rdata <= 32'(coef.rdata);
            apb_state  <= ST_DONE;
          end
        end

        ST_COUNT: begin
          wait_count <= wait_count + 1'b1;
          if (wait_count == 2'd2) begin
            done_rdata <= req_write ? '0 : count_value;
            apb_state  <= ST_DONE;
          end
        end

        ST_STAMP: begin
          done_rdata <= core.stamp_rdata;
          apb_state  <= ST_DONE;
        end

        ST_CMD_READ: begin
          if (host_gnt) begin
            cmd_issued <= cmd_issued + 1'b1;
          end
          if (host_rvalid) begin
            cmd_returned <= cmd_returned + 1'b1;
            if (cmd_returned == 3'd5) begin
              apb_state <= ST_CMD_SHAPE;
            end
          end
        end

        ST_CMD_SHAPE: begin
          apb_state <= ST_CMD_QUOTA;
        end

        ST_CMD_QUOTA: begin
          wait_count <= wait_count + 1'b1;
          if (wait_count == 2'd2) begin
            apb_state <= ST_CMD_SCAN;
          end
        end

        ST_CMD_SCAN: begin
          if (core.cand_done) begin
            cmd_accept <= set_admitted && !overtaken && !report_here;
            done_error <= !(set_admitted && !overtaken && !report_here);
            apb_state  <= ST_DONE;
          end
        end

        default: begin
          cmd_accept <= 1'b0;
          apb_state  <= ST_IDLE;
        end
      endcase
    end
  end

  // The words of a command arrive in request order.
  always_ff @(posedge clk) begin
    if (apb_state == ST_CMD_READ && host_rvalid) begin
      cmd_words[cmd_returned] <= host_rdata;
    end
  end

  assign pready  = (apb_state == ST_DONE);
  assign pslverr = pready && done_error;
  assign prdata  = pready ? done_rdata : '0;

  // REGISTER READ DATA
  logic [NUM_CH-1:0]            busy;
  logic [       1:0][REG_W-1:0] busy_words;  // APPLY_BUSY_LO, APPLY_BUSY_HI

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      busy[ch] = (core.state[ch] != AP_IDLE);
    end
  end

  assign busy_words = (2 * REG_W)'(busy);

  function automatic logic [31:0] register_value();
    logic [31:0] value;
    reg_build_t build;
    reg_state_t status;
    reg_quota_t quota;
    value             = '0;
    build.pool_pages  = 16'(POOL_PAGES);
    build.rate_budget = 8'(RATE_BUDGET);
    build.channels    = 8'(NUM_CH);
    status            = '0;
    status.bank       = core.active_bank[channel_idx];
    status.rate       = core.active_rate[channel_idx];
    status.enable     = core.active_en[channel_idx];
    status.state      = core.state[channel_idx];
    quota             = '0;
    quota.held        = core.held[channel_idx];
    quota.quota       = core.active_quota[channel_idx];
    if (area == AREA_GLOBAL) begin
      case (global_word)
        REG_ID:         value = BLOCK_ID;
        REG_BUILD:      value = build;
        REG_IRQ_STATUS: value = 32'(irq_status);
        REG_IRQ_ENABLE: value = 32'(irq_enable);
        REG_SAMPLES:    value = core.sample_count;
        REG_RATE_USED:  value = 32'(core.rate_used);
        REG_PAGES_USED: value = 32'(core.pages_used);
        REG_DROPS:      value = drop_count;
        REG_OVERRUNS:   value = overrun_count;
        REG_BUSY_LO:    value = busy_words[0];
        REG_BUSY_HI:    value = busy_words[1];
        default:        value = '0;
      endcase
    end else if (channel_word == CH_STATE) begin
      value = status;
    end else if (channel_word == CH_QUOTA) begin
      value = quota;
    end
    return value;
  endfunction

  // GLOBAL COUNTERS AND INTERRUPT
  // A clear in the same cycle as an event leaves 1, and a read returns the count before the event.
  logic             is_command_done;
  logic             global_write;
  logic             clear_drops;
  logic             clear_overruns;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_next;
  logic [IRQ_W-1:0] irq_enable_next;
  logic             refuse_event;

  assign global_write = access && !refused && pwrite && (area == AREA_GLOBAL);
  assign clear_drops = global_write && (global_word == REG_DROPS);
  assign clear_overruns = global_write && (global_word == REG_OVERRUNS);
  assign irq_clear = (global_write && global_word == REG_IRQ_STATUS) ? pwdata[IRQ_W-1:0] : '0;
  assign refuse_event = (apb_state == ST_DONE) && is_command_done && done_error;
  assign irq_status_next = (irq_status & ~irq_clear) | irq_set;
  assign irq_enable_next = (global_write && global_word == REG_IRQ_ENABLE) ? pwdata[IRQ_W-1:0] : irq_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      is_command_done <= 1'b0;
    end else if (access) begin
      is_command_done <= is_command && !refused;
    end
  end

  always_comb begin
    irq_set                        = '0;
    irq_set[IRQ_APPLY_DONE]        = core.apply_done;
    irq_set[IRQ_COMMIT_REFUSED]    = refuse_event;
    irq_set[IRQ_BURST_DROPPED]     = core.drop_event;
    irq_set[IRQ_INPUT_OVERRUN]     = core.overrun_event;
    irq_set[IRQ_INTERNAL_OVERFLOW] = core.internal_event;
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

  rdm_ctrl_counter u_drop_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_drops),
      .event_valid(core.drop_event),
      .count      (drop_count)
  );

  rdm_ctrl_counter u_overrun_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_overruns),
      .event_valid(core.overrun_event),
      .count      (overrun_count)
  );

  // COMMAND
  assign core.cmd_valid = (apb_state == ST_DONE) && cmd_accept;
  assign core.cmd_ch    = req_ch;
  assign core.cmd_flush = req_flush;

endmodule

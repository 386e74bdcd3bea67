// Reference model of the frame collector at its ports, one call per clock cycle.
package tb_ra_fcol_pkg;
  import rdm_pkg::*;
  import rdm_ra_pkg::*;

  localparam int OUT_DELAY = 2;  // start decision to the store port
  localparam int DROP_LATENCY_MIN = 2;
  localparam int NUM_STATUS = 8;

  typedef struct packed {
    logic                 valid;
    logic [CAR_W-1:0]     car;
    logic                 bank;
    logic [FS_ADDR_W-1:0] addr;
    logic [FS_WORD_W-1:0] data;
    logic                 sat;
  } write_t;

  typedef struct packed {
    logic                   valid;
    logic                   bank;
    logic [FRAME_NUM_W-1:0] number;
    ra_cfg_t                cfg;
  } handover_t;

  typedef struct packed {
    frame_status_e          status;
    logic [FRAME_NUM_W-1:0] number;
    logic [63:0]            cause;    // cycle of the item or flush
    logic [63:0]            decided;  // cycle of the start decision
  } drop_t;

  // ARITHMETIC
  function automatic logic [COUNT_W-1:0] extend_stamp(logic [STAMP_W-1:0] stamp,
                                                      logic [COUNT_W-1:0] count);
    logic [STAMP_W-1:0] behind;
    behind = count[STAMP_W-1:0] - stamp;
    return count - COUNT_W'(behind);
  endfunction

  function automatic bit at_or_after(logic [COUNT_W-1:0] stamp, logic [COUNT_W-1:0] mark);
    logic [COUNT_W-1:0] distance;
    distance = stamp - mark;
    return !distance[COUNT_W-1];
  endfunction

  function automatic logic [FS_W-1:0] store_rail(logic signed [SAMP_W-1:0] x, int shift,
                                                 inout bit saturated);
    longint value;
    value = longint'(x);
    if (shift > 0) value = (value + (longint'(1) << (shift - 1))) >>> shift;
    if (value > 2047) begin
      saturated = 1'b1;
      value = 2047;
    end else if (value < -2048) begin
      saturated = 1'b1;
      value = -2048;
    end
    return FS_W'(value);
  endfunction

  function automatic int unsigned frame_items(ra_cfg_t cfg);
    return int'(cfg.num_slots) * int'(cfg.slot_len) * RA_SPS;
  endfunction

  class fcol_model #(
      int NUM_CAR = 4
  );
    localparam int DROP_LATENCY_MAX = 3 * NUM_CAR + 2;

    // INPUTS OF THE CYCLE
    logic                      rst_n;
    logic                      in_valid;
    item_hdr_t                 in_hdr;
    logic signed [ SAMP_W-1:0] in_i;
    logic signed [ SAMP_W-1:0] in_q;
    logic                      mark_valid;
    logic        [COUNT_W-1:0] mark_stamp;
    logic        [COUNT_W-1:0] mark_count;
    ra_cfg_t                   cfg           [NUM_CAR];
    logic        [NUM_CAR-1:0] retune;
    logic        [NUM_CAR-1:0] flush;
    logic        [NUM_CAR-1:0] release_bank;
    logic        [NUM_CAR-1:0] release_which;

    // ITEM AT THE START DECISION
    bit                        reset_seen;
    int                        reset_age;
    bit                        stage_valid;
    item_hdr_t                 stage_hdr;
    logic        [COUNT_W-1:0] stage_stamp;
    logic signed [ SAMP_W-1:0] stage_i;
    logic signed [ SAMP_W-1:0] stage_q;
    longint                    stage_cycle;

    // CARRIER STATE
    bit                        start_valid       [NUM_CAR];
    logic    [    COUNT_W-1:0] start             [NUM_CAR];
    bit                        retune_pending    [NUM_CAR];
    bit                        in_frame          [NUM_CAR];
    bit                        bank              [NUM_CAR];
    int                        addr              [NUM_CAR];
    int                        length            [NUM_CAR];
    logic    [FRAME_NUM_W-1:0] number            [NUM_CAR];
    ra_cfg_t                   snapshot          [NUM_CAR];
    logic    [FRAME_NUM_W-1:0] next_number       [NUM_CAR];
    bit                        held              [NUM_CAR] [2];
    bit                        last_handed       [NUM_CAR];
    logic    [    COUNT_W-1:0] last_stamp        [NUM_CAR];
    bit                        stored_since_reset[NUM_CAR];

    // EXPECTED OUTPUTS
    // Index 0 holds the outputs of the current cycle and index OUT_DELAY those decided in it.
    write_t    write_pipe[OUT_DELAY+1];
    handover_t done_pipe [OUT_DELAY+1] [NUM_CAR];
    drop_t     drops     [    NUM_CAR] [      $];

    // COUNTS
    int frames_started;
    int frames_done;
    int writes;
    int saturations;
    int status_count      [NUM_STATUS];
    int dropped_then_done;
    bit dropped_seen      [   NUM_CAR];
    int other_bank_taken;

    function new();
      reset_seen = 1'b0;
      reset_age  = 0;
      clear_state();
      frames_started = 0;
      frames_done = 0;
      writes = 0;
      saturations = 0;
      dropped_then_done = 0;
      other_bank_taken = 0;
      foreach (status_count[s]) status_count[s] = 0;
    endfunction

    function void clear_state();
      stage_valid = 1'b0;
      for (int c = 0; c < NUM_CAR; c++) begin
        start_valid[c] = 1'b0;
        start[c] = '0;
        retune_pending[c] = 1'b0;
        in_frame[c] = 1'b0;
        bank[c] = 1'b0;
        addr[c] = 0;
        length[c] = 0;
        number[c] = '0;
        snapshot[c] = '0;
        next_number[c] = '0;
        held[c][0] = 1'b0;
        held[c][1] = 1'b0;
        last_handed[c] = 1'b1;
        last_stamp[c] = '0;
        stored_since_reset[c] = 1'b0;
        dropped_seen[c] = 1'b0;
        drops[c].delete();
      end
      for (int k = 0; k <= OUT_DELAY; k++) begin
        write_pipe[k] = '0;
        for (int c = 0; c < NUM_CAR; c++) done_pipe[k][c] = '0;
      end
    endfunction

    // OUTPUTS OF THE CURRENT CYCLE
    function bit ready_now();
      return reset_age >= 1;
    endfunction

    function bit collecting_now(int c);
      return in_frame[c] || (stage_valid && int'(stage_hdr.ch) == c);
    endfunction

    // Start decision of the item in stage, with the flush, retune and release of this cycle.
    function bit stage_starts(int c);
      return stage_valid && stage_hdr.kind == KIND_DATA && int'(stage_hdr.ch) == c &&
          start_valid[c] && at_or_after(stage_stamp, start[c]);
    endfunction

    function void drop(int c, frame_status_e status, logic [FRAME_NUM_W-1:0] frame_number,
                       longint cause, longint decided);
      drop_t event_entry;
      event_entry.status  = status;
      event_entry.number  = frame_number;
      event_entry.cause   = 64'(cause);
      event_entry.decided = 64'(decided);
      drops[c].push_back(event_entry);
      status_count[int'(status)]++;
      if (status == FST_DROPPED) dropped_seen[c] = 1'b1;
    endfunction

    function void store(int c);
      write_t w;
      bit saturated;
      logic [FS_W-1:0] y_i;
      logic [FS_W-1:0] y_q;
      saturated = 1'b0;
      y_i = store_rail(stage_i, int'(snapshot[c].shift), saturated);
      y_q = store_rail(stage_q, int'(snapshot[c].shift), saturated);
      w.valid = 1'b1;
      w.car = CAR_W'(c);
      w.bank = bank[c];
      w.addr = FS_ADDR_W'(addr[c]);
      w.data = {y_q, y_i};
      w.sat = saturated;
      write_pipe[OUT_DELAY] = w;
      last_stamp[c] = stage_stamp;
      stored_since_reset[c] = 1'b1;
      writes++;
      if (saturated) saturations++;
      addr[c]++;
      if (addr[c] == length[c]) begin
        done_pipe[OUT_DELAY][c] = '{
            valid: 1'b1,
            bank: bank[c],
            number: number[c],
            cfg: snapshot[c]
        };
        held[c][bank[c]] = 1'b1;
        last_handed[c] = bank[c];
        in_frame[c] = 1'b0;
        frames_done++;
        if (dropped_seen[c]) begin
          dropped_then_done++;
          dropped_seen[c] = 1'b0;
        end
      end
    endfunction

    function void begin_frame(int c, longint t);
      logic [FRAME_NUM_W-1:0] frame_number;
      bit preferred;
      start_valid[c] = 1'b0;
      frame_number   = next_number[c];
      next_number[c] = next_number[c] + 1'b1;
      frames_started++;
      if (retune_pending[c]) begin
        retune_pending[c] = 1'b0;
        drop(c, FST_RETUNE, frame_number, stage_cycle, t);
      end else if (held[c][0] && held[c][1]) begin
        drop(c, FST_DROPPED, frame_number, stage_cycle, t);
      end else begin
        preferred = !last_handed[c];
        bank[c]   = held[c][preferred] ? !preferred : preferred;
        if (held[c][preferred]) other_bank_taken++;
        in_frame[c] = 1'b1;
        addr[c] = 0;
        length[c] = int'(frame_items(cfg[c]));
        number[c] = frame_number;
        snapshot[c] = cfg[c];
        store(c);
      end
    endfunction

    // CYCLE STEP
    // Called at the end of cycle t with the inputs of that cycle, after its outputs were checked.
    function void advance(longint t);
      int c;
      bit stored;

      if (rst_n !== 1'b1) begin
        clear_state();
        reset_seen = 1'b1;
        reset_age  = 0;
        return;
      end

      // Retune, then flush, then the item
      for (int k = 0; k < NUM_CAR; k++) begin
        if (retune[k]) retune_pending[k] = 1'b1;
        if (flush[k] && in_frame[k]) begin
          in_frame[k] = 1'b0;
          drop(k, FST_CUT, number[k], t, t);
        end
      end

      if (stage_valid && stage_hdr.kind == KIND_DATA && int'(stage_hdr.ch) < NUM_CAR) begin
        c = int'(stage_hdr.ch);
        stored = 1'b0;
        if (in_frame[c]) begin
          if (start_valid[c] && at_or_after(stage_stamp, start[c])) begin
            in_frame[c] = 1'b0;
            drop(c, FST_SHORT, number[c], stage_cycle, t);
          end else begin
            store(c);
            stored = 1'b1;
          end
        end
        if (!stored && !in_frame[c] && cfg[c].enable && start_valid[c] && at_or_after(
                stage_stamp, start[c]
            ))
          begin_frame(c, t);
      end

      // Returned banks serve later cycles
      for (int k = 0; k < NUM_CAR; k++) if (release_bank[k]) held[k][release_which[k]] = 1'b0;

      // Marks and disabled carriers
      for (int k = 0; k < NUM_CAR; k++) begin
        if (!cfg[k].enable) begin
          start_valid[k] = 1'b0;
          next_number[k] = '0;
        end else if (mark_valid) begin
          start_valid[k] = 1'b1;
          start[k] = mark_stamp + COUNT_W'(cfg[k].offset);
        end
      end

      // Item taken this cycle
      stage_valid = in_valid && ready_now();
      if (stage_valid) begin
        stage_hdr = in_hdr;
        stage_stamp = extend_stamp(in_hdr.stamp, mark_count);
        stage_i = in_i;
        stage_q = in_q;
        stage_cycle = t;
      end

      for (int k = 0; k < OUT_DELAY; k++) begin
        write_pipe[k] = write_pipe[k+1];
        for (int m = 0; m < NUM_CAR; m++) done_pipe[k][m] = done_pipe[k+1][m];
      end
      write_pipe[OUT_DELAY] = '0;
      for (int m = 0; m < NUM_CAR; m++) done_pipe[OUT_DELAY][m] = '0;
      reset_age++;
    endfunction
  endclass

endpackage

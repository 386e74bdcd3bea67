// Burst symbols of an accepted payload: trellis encoder, interleaver, sync word and phase indices.
module rdm_ra_can_sym
  import rdm_ra_pkg::*;
  import rdm_ra_can_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMMAND
    input  logic                     start,
    input  logic [             63:0] sync,
    input  logic [RA_SYNC_LEN_W-1:0] sync_len,
    input  logic [              4:0] rows,
    input  logic [              4:0] cols,
    input  logic [    PAYLOAD_W-1:0] bits,
    output logic                     done,

    // PHASE INDEX READS
    input  logic [  SYM_IDX_W-1:0] est_index,
    output logic [PHASE_IDX_W-1:0] est_phase,
    input  logic [  SYM_IDX_W-1:0] track_index,
    output logic [PHASE_IDX_W-1:0] track_phase
);

  typedef enum logic [1:0] {
    SYM_IDLE,
    SYM_ENCODE,
    SYM_DIFF
  } sym_state_e;

  sym_state_e                   state;
  logic       [PHASE_IDX_W-1:0] store                    [BURST_MAX];
  logic       [       RC_W-1:0] coded;  // coded symbol t
  logic       [       RC_W-1:0] block_len;
  logic       [            4:0] row;
  logic       [            4:0] col;
  logic       [  SYM_IDX_W-1:0] address;
  logic       [            3:0] trellis;
  logic       [  SYM_IDX_W-1:0] symbol;
  logic       [  SYM_CNT_W-1:0] burst_len;
  logic       [PHASE_IDX_W-1:0] phase;

  // TRELLIS ENCODER
  logic                   z1;
  logic                   z2;
  logic [PHASE_IDX_W-1:0] coded_point;
  logic [            3:0] trellis_next;

  always_comb begin
    if (coded + RC_W'(2) < block_len) begin
      z1 = bits[{coded[RC_W-2:0], 1'b0}];
      z2 = bits[{coded[RC_W-2:0], 1'b1}];
    end else begin
      // Both termination steps take this rule: applied to the state that the first step leaves,
      // it gives the second step's inputs.
      z1 = trellis[1] ^ trellis[2];
      z2 = trellis[0] ^ trellis[1];
    end
    coded_point = {z2, z1, trellis[0]};
    trellis_next = {
      trellis[0], trellis[3] ^ z2, trellis[2] ^ z1 ^ z2, trellis[1] ^ trellis[0] ^ z2
    };
  end

  // DIFFERENTIAL ENCODER
  logic [PHASE_IDX_W-1:0] diff_point;

  assign diff_point = (symbol < SYM_IDX_W'(sync_len)) ? {sync[{symbol[4:0], 1'b1}], sync[{symbol[4:0], 1'b0}], 1'b0} :
      store[symbol];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SYM_IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        SYM_IDLE:   if (start) state <= SYM_ENCODE;
        SYM_ENCODE: if (coded + RC_W'(1) == block_len) state <= SYM_DIFF;
        default: begin
          if (SYM_CNT_W'(symbol) + SYM_CNT_W'(1) == burst_len) begin
            state <= SYM_IDLE;
            done  <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      SYM_IDLE: begin
        block_len <= RC_W'(rows) * RC_W'(cols);
        burst_len <= SYM_CNT_W'(sync_len) + SYM_CNT_W'(rows) * SYM_CNT_W'(cols);
        coded     <= '0;
        row       <= '0;
        col       <= '0;
        address   <= SYM_IDX_W'(sync_len);
        trellis   <= '0;
        symbol    <= '0;
        phase     <= '0;
      end
      SYM_ENCODE: begin
        store[address] <= coded_point;
        trellis        <= trellis_next;
        coded          <= coded + RC_W'(1);
        if (col + 5'd1 == cols) begin
          col     <= '0;
          row     <= row + 5'd1;
          address <= SYM_IDX_W'(sync_len) + SYM_IDX_W'(row) + SYM_IDX_W'(1);
        end else begin
          col     <= col + 5'd1;
          address <= address + SYM_IDX_W'(rows);
        end
      end
      default: begin
        store[symbol] <= phase + diff_point;
        phase         <= phase + diff_point;
        symbol        <= symbol + SYM_IDX_W'(1);
      end
    endcase
  end

  assign est_phase   = store[est_index];
  assign track_phase = store[track_index];

endmodule

// Trellis of the 16-state 8-PSK code and the decoder's internal records.
package rdm_dec_pkg;
  import rdm_pkg::*;

  // TRELLIS
  localparam int unsigned NUM_STATES = 16;
  localparam int unsigned STATE_W = 4;
  localparam int unsigned NUM_INPUTS = 4;
  localparam int unsigned INPUT_W = 2;  // u = 2·z2 + z1
  localparam int unsigned NUM_POINTS = 8;
  localparam int unsigned POINT_W = 3;

  // BLOCK GEOMETRY
  localparam int unsigned SHAPE_W = 5;  // R and C, 1..16
  localparam int unsigned INDEX_W = 4;  // row and column address
  localparam int unsigned STEP_W = 8;  // step t within a block, R·C <= 256
  localparam int unsigned SEG_LEN = 16;  // traceback segment in steps
  localparam int unsigned SEG_W = 4;  // segment index, t[7:4]

  // SURVIVOR STORE
  localparam int unsigned DECISION_W = NUM_STATES * INPUT_W;
  localparam int unsigned SURV_W = DECISION_W + POINT_W + 1;  // {fade, hard decision, survivors}
  localparam int unsigned SURV_DEPTH = 2 * (1 << STEP_W);  // two banks of 256 steps
  localparam int unsigned SURV_ADDR_W = STEP_W + 1;

  // METRICS
  localparam int unsigned PRODUCT_W = 16;  // 181·(I + Q) and 256·I with 7-bit rails
  localparam logic signed [PM_W-1:0] PM_START = -(PM_W'(1) <<< 18);

  // Predecessor of state s' for input u; state bit 0 is s1 and bit 3 is s4.
  function automatic logic [STATE_W-1:0] pred_state(input logic [STATE_W-1:0] next_state,
                                                    input logic [INPUT_W-1:0] u);
    logic [STATE_W-1:0] state;
    state[0] = next_state[3];
    state[1] = next_state[0] ^ next_state[3] ^ u[1];
    state[2] = next_state[1] ^ u[0] ^ u[1];
    state[3] = next_state[2] ^ u[1];
    return state;
  endfunction

  // Point on the branch for input u, given s4 of the next state (s1 of the predecessor).
  function automatic logic [POINT_W-1:0] branch_point(input logic next_s4,
                                                      input logic [INPUT_W-1:0] u);
    return {u, next_s4};
  endfunction

  // JOB RECORDS
  typedef struct packed {
    item_hdr_t          hdr;
    job_e               job;
    logic               half;
    logic [SHAPE_W-1:0] rows;
    logic [SHAPE_W-1:0] cols;
    end_cause_e         cause;
  } job_t;

  typedef struct packed {
    item_hdr_t  hdr;
    job_e       job;
    end_cause_e cause;
    logic       bank;   // survivor bank of a BLOCK
  } trace_job_t;

  // One trellis step entering the metric pipeline
  typedef struct packed {
    logic              first;
    logic              last;
    logic              bank;
    logic [STEP_W-1:0] step;
  } step_token_t;

  // One survivor read of the traceback
  typedef struct packed {
    logic               locate;       // first pass, records segment start states
    logic               from_zero;    // starts from state 0 after the last step
    logic               from_record;  // starts from a recorded segment start state
    logic               fill_bank;    // reversal buffer bank of a second-pass read
    logic [INDEX_W-1:0] emit_end;     // last index of the segment that is sent
    logic [STEP_W-1:0]  step;
  } trace_token_t;

  function automatic logic is_block(input kind_e kind, input job_e job);
    return kind == KIND_DATA && job == JOB_BLOCK;
  endfunction

endpackage

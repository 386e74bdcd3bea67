// Step budgets of the SIC unit stand-ins in the proofs of the random-access demodulator.
package rdm_ra_formal_pkg;

  // UNIT BUDGETS
  // Cycles from an accepted request to its done pulse. They replace the specification's
  // budgets to keep traces and counters short.
  localparam int unsigned FORMAL_DET_CYCLES = 3;
  localparam int unsigned FORMAL_DEM_CYCLES = 3;
  localparam int unsigned FORMAL_DEC_CYCLES = 2;
  localparam int unsigned FORMAL_ACC_CYCLES = 2;
  localparam int unsigned FORMAL_CAN_CYCLES = 3;
  localparam int unsigned FORMAL_READY_MAX = 2;  // cycles a request may wait to be taken

  // Own cycles of the sequencer in one step, with every request taken at READY_MAX
  localparam int unsigned FORMAL_SEQ_CYCLES = 26;

  localparam int unsigned FORMAL_STEP_CYCLES = FORMAL_DET_CYCLES + FORMAL_SEQ_CYCLES +
      rdm_ra_pkg::CAND_MAX * (FORMAL_DEM_CYCLES + FORMAL_DEC_CYCLES + FORMAL_ACC_CYCLES +
                              FORMAL_CAN_CYCLES);

endpackage

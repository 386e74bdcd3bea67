// Sequencer to frame store: which carrier's bank the SIC port serves, and the frame length.
interface rdm_ra_fs_sel_if;
  import rdm_ra_pkg::*;

  logic [  CAR_W-1:0] car;
  logic               bank;
  logic [FS_ADDR_W:0] length;  // N_S·L_S·4 samples
  logic [        1:0] user;  // 0 detector, 1 demodulator, 2 canceller

  modport seq(output car, output bank, output length, output user);
  modport fbuf(input car, input bank, input length, input user);
endinterface

// SIC access to the frame in SIC: reads from the detector, demodulator and canceller, writes from
// the canceller. Read data follows the address by FS_RD_LAT cycles and is zero outside the frame.
interface rdm_ra_fs_if;
  import rdm_ra_pkg::*;

  logic                         rd_en;
  logic signed [FS_SADDR_W-1:0] rd_addr;  // sample of the frame, may lie outside it
  logic        [ FS_WORD_W-1:0] rd_data;
  logic                         wr_en;
  logic        [ FS_ADDR_W-1:0] wr_addr;  // inside the frame only
  logic        [ FS_WORD_W-1:0] wr_data;

  modport user(
      output rd_en,
      output rd_addr,
      input rd_data,
      output wr_en,
      output wr_addr,
      output wr_data
  );
  modport store(
      input rd_en,
      input rd_addr,
      output rd_data,
      input wr_en,
      input wr_addr,
      input wr_data
  );
  modport monitor(
      input rd_en,
      input rd_addr,
      input rd_data,
      input wr_en,
      input wr_addr,
      input wr_data
  );
endinterface

// Writes the words of every 1024 x 32 SRAM model to a file when simulation ends.
module rdm_ra_bank_dump #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32
) (
    input logic [WIDTH-1:0] mem[DEPTH]
);

  localparam int unsigned BANK_DEPTH = 1024;
  localparam int unsigned BANK_WIDTH = 32;

  // Files are appended to, so that every macro of the run lands in one file under its own path.
  final begin
    string path;
    int    file;
    if (DEPTH == BANK_DEPTH && WIDTH == BANK_WIDTH && $value$plusargs("bank_dump=%s", path)) begin
      file = $fopen(path, "a");
      $fdisplay(file, "# %m");
      for (int unsigned word = 0; word < DEPTH; word++) begin
        $fdisplay(file, "%h", mem[word]);
      end
      $fclose(file);
    end
  end

endmodule

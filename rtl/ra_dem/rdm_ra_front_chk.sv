// Assertions on the front end's request, reads and symbol stream, in every instance.
module rdm_ra_front_chk
  import rdm_ra_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         req_valid,
    input logic                         req_ready,
    input logic        [     POS_W-1:0] req_pos,
    input logic signed [    FREQ_W-1:0] req_freq,
    input logic        [           7:0] req_first,
    input logic        [           7:0] req_count,
    input logic                         fs_rd_en,
    input logic signed [FS_SADDR_W-1:0] fs_rd_addr,
    input logic                         out_valid,
    input logic        [           7:0] out_index,
    input logic                         done
);

  localparam int unsigned POS_LIMIT = 1 << 17;  // keeps every address inside 15 bits signed
  localparam int unsigned SYM_LIMIT = 256;
  localparam int unsigned FILL_READS = 32;

  // REQUEST
  property p_request_held;
    @(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
        {req_pos, req_freq, req_first, req_count}
    );
  endproperty
  assert property (p_request_held);

  property p_request_legal;
    @(posedge clk) disable iff (!rst_n)
      req_valid |-> req_count != '0 && 32'(req_pos) < POS_LIMIT
        && 32'(req_first) + 32'(req_count) <= SYM_LIMIT;
  endproperty
  assert property (p_request_legal);

  // ONE REQUEST AT A TIME
  logic        busy;
  logic [ 7:0] first;
  logic [ 7:0] count;
  logic [ 8:0] symbols;
  logic [10:0] reads;
  logic        accept;

  assign accept = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (accept) begin
      busy <= 1'b1;
    end else if (done) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      first   <= req_first;
      count   <= req_count;
      symbols <= '0;
      reads   <= '0;
    end else begin
      symbols <= symbols + 9'(out_valid);
      reads   <= reads + 11'(fs_rd_en);
    end
  end

  property p_not_ready_when_busy;
    @(posedge clk) disable iff (!rst_n) busy && !done |-> !req_ready;
  endproperty
  assert property (p_not_ready_when_busy);

  // READS
  property p_reads_in_request;
    @(posedge clk) disable iff (!rst_n) fs_rd_en |-> busy;
  endproperty
  assert property (p_reads_in_request);

  property p_reads_consecutive;
    @(posedge clk) disable iff (!rst_n) fs_rd_en ##1 fs_rd_en |-> fs_rd_addr == $past(
        fs_rd_addr
    ) + 1'b1;
  endproperty
  assert property (p_reads_consecutive);

  property p_read_count;
    @(posedge clk) disable iff (!rst_n) done |-> 32'(reads) == 4 * 32'(count) + FILL_READS;
  endproperty
  assert property (p_read_count);

  // SYMBOLS
  property p_symbols_in_request;
    @(posedge clk) disable iff (!rst_n) out_valid |-> busy && !done;
  endproperty
  assert property (p_symbols_in_request);

  property p_symbol_spacing;
    @(posedge clk) disable iff (!rst_n) out_valid |=> !out_valid [* 3];
  endproperty
  assert property (p_symbol_spacing);

  property p_symbol_order;
    @(posedge clk) disable iff (!rst_n) out_valid |-> out_index == first + 8'(symbols);
  endproperty
  assert property (p_symbol_order);

  property p_done_after_last;
    @(posedge clk) disable iff (!rst_n) done |-> busy && $past(
        out_valid
    ) && 32'(symbols) == 32'(count) && !fs_rd_en;
  endproperty
  assert property (p_done_after_last);

  // KNOWN CONTROL
  property p_control_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {req_ready, fs_rd_en, out_valid, done}
    );
  endproperty
  assert property (p_control_known);

endmodule

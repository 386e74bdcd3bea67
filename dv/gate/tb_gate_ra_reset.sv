// Reset of the synthesized random-access small build from an unknown state, with the control outputs checked.
`timescale 1ns / 1ps
module tb_gate_ra_reset;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned IDLE_CYCLES = 500;
  localparam int unsigned APB_TIMEOUT = 64;
  localparam logic [31:0] ID_VALUE = 32'h5244_5241;
  localparam logic [15:0] ID_ADDR = 16'h0000;
  localparam logic [15:0] BUILD_ADDR = 16'h0004;
  localparam logic [31:0] BUILD_VALUE = {16'd32, 8'd2, 8'd1};  // pool pages, banks, carriers

  logic        clk = 1'b0;
  logic        rst_n;
  logic        s_axis_tvalid;
  logic [31:0] s_axis_tdata;
  logic [ 0:0] s_axis_tuser;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [31:0] m_axis_tdata;
  logic [12:0] m_axis_tuser;
  logic        m_axis_tlast;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  int unsigned errors = 0;

  rdm_ra_top u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  always #8.138 clk = ~clk;

  function automatic void check_controls(string when);
    if ($isunknown({m_axis_tvalid, m_axis_tlast, pready, pslverr, irq})) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR: %s: tvalid %b tlast %b pready %b pslverr %b irq %b", when, m_axis_tvalid,
                 m_axis_tlast, pready, pslverr, irq);
      end
    end
  endfunction

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    int unsigned waited = 0;
    @(posedge clk);
    psel   <= 1'b1;
    paddr  <= addr;
    pwrite <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < APB_TIMEOUT);
    data = prdata;
    if (pready !== 1'b1) begin
      errors++;
      $display("ERROR: read of 0x%04h got no PREADY in %0d cycles", addr, APB_TIMEOUT);
    end else if (pslverr !== 1'b0) begin
      errors++;
      $display("ERROR: read of 0x%04h ended with PSLVERR %b", addr, pslverr);
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    logic [31:0] data;

    // Inputs idle, every register of the netlist unknown
    rst_n         = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    m_axis_tready = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Outputs known from the first cycle after reset
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      check_controls("after reset");
    end

    apb_read(ID_ADDR, data);
    if (data !== ID_VALUE) begin
      errors++;
      $display("ERROR: ID read 0x%08h, expected 0x%08h", data, ID_VALUE);
    end
    apb_read(BUILD_ADDR, data);
    if (data !== BUILD_VALUE) begin
      errors++;
      $display("ERROR: BUILD read 0x%08h, expected 0x%08h", data, BUILD_VALUE);
    end

    repeat (20) begin
      @(negedge clk);
      check_controls("after the reads");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule

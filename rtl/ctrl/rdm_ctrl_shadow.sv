// Shadow store with one port shared by the unit loads and the host.
module rdm_ctrl_shadow #(
    parameter int unsigned NUM_CH = 48,
    parameter int unsigned HOST_WAIT = 16,  // cycles a host access yields to unit loads
    localparam int unsigned IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
           rdm_shadow_rd_if.server             shadow_pwr,
           rdm_shadow_rd_if.server             shadow_tim,
           rdm_shadow_rd_if.server             shadow_frm,
    input  logic                               host_req,
    input  logic                               host_write,
    input  logic                   [IDX_W-1:0] host_ch,
    input  logic                   [      3:0] host_word,
    input  logic                   [     31:0] host_wdata,
    output logic                               host_gnt,
    output logic                               host_rvalid,
    output logic                   [     31:0] host_rdata
);

  localparam int unsigned UNITS = 3;

  typedef enum logic [1:0] {
    OWNER_PWR  = 2'd0,
    OWNER_TIM  = 2'd1,
    OWNER_FRM  = 2'd2,
    OWNER_HOST = 2'd3
  } owner_e;

  // REQUESTS
  logic [UNITS-1:0] unit_req;
  logic [IDX_W-1:0] unit_ch  [UNITS];
  logic [      3:0] unit_word[UNITS];

  assign unit_req     = {shadow_frm.req, shadow_tim.req, shadow_pwr.req};
  assign unit_ch[0]   = shadow_pwr.ch[IDX_W-1:0];
  assign unit_ch[1]   = shadow_tim.ch[IDX_W-1:0];
  assign unit_ch[2]   = shadow_frm.ch[IDX_W-1:0];
  assign unit_word[0] = shadow_pwr.word;
  assign unit_word[1] = shadow_tim.word;
  assign unit_word[2] = shadow_frm.word;

  // ARBITER
  // Units go first and rotate among themselves. A host access that has waited
  // HOST_WAIT cycles takes the next slot, which bounds the APB wait.
  logic   [$clog2(HOST_WAIT+1)-1:0] host_age;
  logic   [                    1:0] last_unit;
  logic                             host_force;
  logic                             grant;
  owner_e                           owner;
  logic   [                    1:0] pick;
  logic                             pick_valid;

  assign host_force = host_req && (32'(host_age) >= HOST_WAIT);

  always_comb begin
    pick       = 2'd0;
    pick_valid = 1'b0;
    for (int step = 1; step <= UNITS; step++) begin
      int unsigned unit;
      unit = 32'(last_unit) + 32'(step);
      if (unit >= UNITS) begin
        unit = unit - UNITS;
      end
      if (!pick_valid && unit_req[unit]) begin
        pick       = 2'(unit);
        pick_valid = 1'b1;
      end
    end
  end

  always_comb begin
    grant = 1'b1;
    owner = OWNER_HOST;
    if (host_force) begin
      owner = OWNER_HOST;
    end else if (pick_valid) begin
      owner = owner_e'(pick);
    end else if (!host_req) begin
      grant = 1'b0;
    end
  end

  assign host_gnt       = grant && (owner == OWNER_HOST);
  assign shadow_pwr.gnt = grant && (owner == OWNER_PWR);
  assign shadow_tim.gnt = grant && (owner == OWNER_TIM);
  assign shadow_frm.gnt = grant && (owner == OWNER_FRM);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_age  <= '0;
      last_unit <= 2'(UNITS - 1);
    end else begin
      if (!host_req || host_gnt) begin
        host_age <= '0;
      end else if (32'(host_age) < HOST_WAIT) begin
        host_age <= host_age + 1'b1;
      end
      if (grant && owner != OWNER_HOST) begin
        last_unit <= owner;
      end
    end
  end

  // STORE
  logic [IDX_W-1:0] ram_ch;
  logic [      3:0] ram_word;
  logic             ram_we;
  logic [     31:0] ram_rdata;

  always_comb begin
    ram_ch   = host_ch;
    ram_word = host_word;
    if (owner != OWNER_HOST) begin
      ram_ch   = unit_ch[owner];
      ram_word = unit_word[owner];
    end
  end

  assign ram_we = host_gnt && host_write;

  rdm_ram_1p #(
      .DEPTH  (NUM_CH * rdm_pkg::SHADOW_WORDS),
      .WIDTH  (32),
      .OUT_REG(1'b1)
  ) u_store (
      .clk  (clk),
      .en   (grant),
      .we   (ram_we),
      .addr ({ram_ch, ram_word}),
      .wdata(host_wdata),
      .wmask('1),
      .rdata(ram_rdata)
  );

  // READ RETURN
  logic   read1_valid;
  logic   read2_valid;
  owner_e read1_owner;
  owner_e read2_owner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read1_valid <= 1'b0;
      read2_valid <= 1'b0;
    end else begin
      read1_valid <= grant && !ram_we;
      read2_valid <= read1_valid;
    end
    read1_owner <= owner;
    read2_owner <= read1_owner;
  end

  assign shadow_pwr.rvalid = read2_valid && (read2_owner == OWNER_PWR);
  assign shadow_tim.rvalid = read2_valid && (read2_owner == OWNER_TIM);
  assign shadow_frm.rvalid = read2_valid && (read2_owner == OWNER_FRM);
  assign host_rvalid       = read2_valid && (read2_owner == OWNER_HOST);
  assign shadow_pwr.rdata  = ram_rdata;
  assign shadow_tim.rdata  = ram_rdata;
  assign shadow_frm.rdata  = ram_rdata;
  assign host_rdata        = ram_rdata;

endmodule

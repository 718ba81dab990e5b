// Start from X: the control outputs of sur_top through and after reset

module tb_gate_reset #(
  parameter ACCOUNTS   = 16384,
  parameter GROUPS     = 4096,
  parameter LIMITS     = 4096,
  parameter SYMBOLS    = 16384,
  parameter ORDERS     = 32768,
  parameter INDEX_SETS = 8192,
  parameter POS_SETS   = 16384,
  parameter WASH_SETS  = 4096
);

  localparam int RESET_CYCLES = 8;
  localparam int SYNC_CYCLES = 2;
  localparam int AXIL_WAIT = 16;
  localparam logic [31:0] ID_VALUE = 32'h5350_5452;

  logic clk = 1'b0;
  always #2 clk = ~clk;

  // Every input starts unknown, and none is driven to a value before reset
  // asserts, so nothing of the gate has a known start.
  logic          rst_n;
  logic [ 63:0]  time_ns;
  logic          s_ord_tvalid;
  logic [255:0]  s_ord_tdata;
  logic          s_ord_tlast;
  logic [  4:0]  s_ord_tuser;
  logic          s_evt_tvalid;
  logic [255:0]  s_evt_tdata;
  logic          s_evt_tlast;
  logic [  0:0]  s_evt_tuser;
  logic          m_egr_tready;
  logic          m_rej_tready;
  logic          s_axil_awvalid;
  logic [ 15:0]  s_axil_awaddr;
  logic          s_axil_wvalid;
  logic [ 31:0]  s_axil_wdata;
  logic [  3:0]  s_axil_wstrb;
  logic          s_axil_bready;
  logic          s_axil_arvalid;
  logic [ 15:0]  s_axil_araddr;
  logic          s_axil_rready;

  wire           s_ord_tready;
  wire           s_evt_tready;
  wire           m_egr_tvalid;
  wire  [255:0]  m_egr_tdata;
  wire           m_egr_tlast;
  wire  [  3:0]  m_egr_tdest;
  wire  [ 31:0]  m_egr_tuser;
  wire           m_rej_tvalid;
  wire  [127:0]  m_rej_tdata;
  wire           m_rej_tlast;
  wire           s_axil_awready;
  wire           s_axil_wready;
  wire           s_axil_bvalid;
  wire  [  1:0]  s_axil_bresp;
  wire           s_axil_arready;
  wire           s_axil_rvalid;
  wire  [ 31:0]  s_axil_rdata;
  wire  [  1:0]  s_axil_rresp;
  wire           irq;

  sur_top #(
    .ACCOUNTS   (ACCOUNTS),
    .GROUPS     (GROUPS),
    .LIMITS     (LIMITS),
    .SYMBOLS    (SYMBOLS),
    .ORDERS     (ORDERS),
    .INDEX_SETS (INDEX_SETS),
    .POS_SETS   (POS_SETS),
    .WASH_SETS  (WASH_SETS)
  ) u_dut (.*);

  wire [9:0] controls = {s_ord_tready, s_evt_tready, m_egr_tvalid, m_rej_tvalid, s_axil_awready,
                         s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq};
  localparam string NAMES = "s_ord_tready s_evt_tready m_egr_tvalid m_rej_tvalid s_axil_awready s_axil_wready s_axil_bvalid s_axil_arready s_axil_rvalid irq";

  int errors = 0;
  int cycle = 0;
  bit in_reset = 1'b0;
  bit released = 1'b0;
  int released_edges = 0;
  int init_edges = -1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (released)
      released_edges <= released_edges + 1;
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 20)
      $error("cycle %0d: %s", cycle, text);
  endfunction

  // Outputs are read at the falling edge, where they have settled. Through
  // reset and the two edges of the synchronizer every control output is low,
  // and from then on each one is 0 or 1.
  always @(negedge clk) begin
    if (in_reset || (released && released_edges < SYNC_CYCLES)) begin
      if (controls !== '0)
        fail($sformatf("control outputs %b in reset, expected all low (%s)", controls, NAMES));
    end else if (released && $isunknown(controls)) begin
      fail($sformatf("control outputs %b unknown after reset (%s)", controls, NAMES));
    end
    if (released && init_edges < 0 && s_ord_tready === 1'b1 && s_evt_tready === 1'b1)
      init_edges = released_edges;
  end

  // Drive at the falling edge and look one unit later, so that an arready
  // that follows arvalid has settled before the rising edge takes it.
  task automatic half_step();
    @(negedge clk);
    #1;
  endtask

  task automatic axil_read(input logic [15:0] address, output logic [31:0] data, output logic [1:0] resp);
    int waited = 0;
    @(negedge clk);
    s_axil_araddr  = address;
    s_axil_arvalid = 1'b1;
    #1;
    while (s_axil_arready !== 1'b1 && waited < AXIL_WAIT) begin
      half_step();
      waited++;
    end
    if (s_axil_arready !== 1'b1)
      fail($sformatf("no arready for 0x%04h within %0d cycles", address, AXIL_WAIT));
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 'x;
    #1;
    waited = 0;
    while (s_axil_rvalid !== 1'b1 && waited < AXIL_WAIT) begin
      half_step();
      waited++;
    end
    if (s_axil_rvalid !== 1'b1)
      fail($sformatf("no read response at 0x%04h within %0d cycles", address, AXIL_WAIT));
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(posedge clk);
  endtask

  initial begin
    int          max_cycles;
    int          hold_cycles;
    logic [31:0] data;
    logic [ 1:0] resp;
    max_cycles  = 20_000;
    hold_cycles = 200;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("hold_cycles=%d", hold_cycles));

    // rst_n falls between two edges after a few cycles unknown
    repeat (3) @(posedge clk);
    #1;
    rst_n    = 1'b0;
    in_reset = 1'b1;
    repeat (RESET_CYCLES - 1) @(posedge clk);

    // Inputs the gate ignores in reset take their idle values before it ends
    @(negedge clk);
    s_ord_tvalid   = 1'b0;
    s_evt_tvalid   = 1'b0;
    m_egr_tready   = 1'b1;
    m_rej_tready   = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b1;
    s_axil_rready  = 1'b1;
    time_ns        = 64'd1_000_000;
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
    released = 1'b1;
    while (released_edges < SYNC_CYCLES)
      @(posedge clk);

    // The control port takes transfers from the second cycle after the internal
    // reset ends
    axil_read(16'h0000, data, resp);
    if (data !== ID_VALUE || resp !== 2'b00)
      fail($sformatf("ID read 0x%08h resp %b during the init sweep, expected 0x%08h OKAY", data, resp, ID_VALUE));

    // The stream inputs open when the init sweep ends
    while (init_edges < 0 && released_edges < max_cycles)
      @(posedge clk);
    if (init_edges < 0)
      fail($sformatf("s_ord_tready and s_evt_tready still not high %0d cycles after reset", max_cycles));
    else
      $display("init sweep ended %0d cycles after rst_n rose", init_edges);
    axil_read(16'h000C, data, resp);
    if ($isunknown(data) || resp !== 2'b00)
      fail($sformatf("STATUS read 0x%08h resp %b after the init sweep", data, resp));
    repeat (hold_cycles) @(posedge clk);

    if (errors == 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

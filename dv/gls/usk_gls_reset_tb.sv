// =============================================================================
// usk_gls_reset_tb.sv : netlist reset from unknown state
// =============================================================================

module usk_gls_reset_tb;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int unsigned CAMERAS = 4;
  localparam int unsigned AXIS_W = 48;
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [31:0] ID_VALUE = 32'h5553_0101;

  int unsigned     reset_cycles = 16;
  int unsigned     idle_cycles = 4000;
  int              errors = 0;

  // ===========================================================================
  // Clock and ports
  // ===========================================================================
  // The netlist has no initial values, so every register starts unknown
  // until reset reaches it.
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic [       CAMERAS-1:0] s_axis_tvalid;
  logic [       CAMERAS-1:0] s_axis_tready;
  logic [CAMERAS*AXIS_W-1:0] s_axis_tdata;
  logic [       CAMERAS-1:0] s_axis_tuser;
  logic [       CAMERAS-1:0] s_axis_tlast;
  logic [              15:0] paddr;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [              31:0] pwdata;
  logic [               3:0] pstrb;
  logic [               2:0] pprot;
  logic [              31:0] prdata;
  logic                      pready;
  logic                      pslverr;
  logic [               3:0] m_axi_awid;
  logic [              39:0] m_axi_awaddr;
  logic [               7:0] m_axi_awlen;
  logic [               2:0] m_axi_awsize;
  logic [               1:0] m_axi_awburst;
  logic [               3:0] m_axi_awcache;
  logic [               2:0] m_axi_awprot;
  logic                      m_axi_awvalid;
  logic                      m_axi_awready;
  logic [             127:0] m_axi_wdata;
  logic [              15:0] m_axi_wstrb;
  logic                      m_axi_wlast;
  logic                      m_axi_wvalid;
  logic                      m_axi_wready;
  logic [               3:0] m_axi_bid;
  logic [               1:0] m_axi_bresp;
  logic                      m_axi_bvalid;
  logic                      m_axi_bready;
  logic [               3:0] m_axi_arid;
  logic [              39:0] m_axi_araddr;
  logic [               7:0] m_axi_arlen;
  logic [               2:0] m_axi_arsize;
  logic [               1:0] m_axi_arburst;
  logic [               3:0] m_axi_arcache;
  logic [               2:0] m_axi_arprot;
  logic                      m_axi_arvalid;
  logic                      m_axi_rready;
  // Read channels held idle
  wire                       m_axi_arready = 1'b0;
  wire  [               3:0] m_axi_rid = '0;
  wire  [             127:0] m_axi_rdata = '0;
  wire  [               1:0] m_axi_rresp = '0;
  wire                       m_axi_rlast = 1'b0;
  wire                       m_axi_rvalid = 1'b0;
  logic [       CAMERAS-1:0] irq_cam;
  logic                      irq_err;

  usk_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .irq_cam      (irq_cam),
      .irq_err      (irq_err)
  );

  // ===========================================================================
  // Idle inputs
  // ===========================================================================
  // No stream beat, no APB access and no write response. The subordinate is
  // ready, so a stray request would be taken and show up below.
  initial begin
    s_axis_tvalid = '0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    s_axis_tlast  = '0;
    paddr         = '0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    m_axi_awready = 1'b1;
    m_axi_wready  = 1'b1;
    m_axi_bid     = '0;
    m_axi_bresp   = '0;
    m_axi_bvalid  = 1'b0;
  end

  // ===========================================================================
  // Output groups
  // ===========================================================================
  // Handshakes and interrupts must be low from the first edge in reset. The
  // bready and rready outputs follow rst_n and may rise in the cycle it rises,
  // so the reset window is checked only while rst_n is low.
  // Tie-offs and the APB error flag must be known once reset ends. Payloads
  // qualified by a valid are only reported. The write strobe is payload of
  // the W channel, and it is no tie-off in a build with the label image.
  logic [14:0] low_in_reset;
  logic        payload_unknown;

  assign low_in_reset = {
    s_axis_tready,
    pready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq_cam,
    irq_err
  };
  assign payload_unknown = $isunknown(
      {
        prdata,
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_wdata,
        m_axi_wstrb,
        m_axi_wlast,
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen
      }
  );

  function automatic string unknown_controls();
    string text;
    text = "";
    if ($isunknown(s_axis_tready)) text = {text, " s_axis_tready"};
    if ($isunknown(pready)) text = {text, " pready"};
    if ($isunknown(pslverr)) text = {text, " pslverr"};
    if ($isunknown(m_axi_awvalid)) text = {text, " m_axi_awvalid"};
    if ($isunknown(m_axi_awsize)) text = {text, " m_axi_awsize"};
    if ($isunknown(m_axi_awburst)) text = {text, " m_axi_awburst"};
    if ($isunknown(m_axi_awcache)) text = {text, " m_axi_awcache"};
    if ($isunknown(m_axi_awprot)) text = {text, " m_axi_awprot"};
    if ($isunknown(m_axi_wvalid)) text = {text, " m_axi_wvalid"};
    if ($isunknown(m_axi_bready)) text = {text, " m_axi_bready"};
    if ($isunknown(m_axi_arvalid)) text = {text, " m_axi_arvalid"};
    if ($isunknown(m_axi_arsize)) text = {text, " m_axi_arsize"};
    if ($isunknown(m_axi_arburst)) text = {text, " m_axi_arburst"};
    if ($isunknown(m_axi_arcache)) text = {text, " m_axi_arcache"};
    if ($isunknown(m_axi_arprot)) text = {text, " m_axi_arprot"};
    if ($isunknown(m_axi_rready)) text = {text, " m_axi_rready"};
    if ($isunknown(irq_cam)) text = {text, " irq_cam"};
    if ($isunknown(irq_err)) text = {text, " irq_err"};
    return text;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  function void fail(string message);
    errors++;
    if (errors <= 20) $error("gls reset: %s", message);
  endfunction

  task automatic check_reset_window();
    // The first edge loads the reset values, so checks start one edge later
    @(posedge clk);
    for (int unsigned i = 1; i < reset_cycles; i++) begin
      @(negedge clk);
      if (low_in_reset !== '0)
        fail($sformatf(
             "cycle %0d in reset: handshakes and interrupts %b, expected all low",
             cycle,
             low_in_reset
             ));
      @(posedge clk);
    end
  endtask

  task automatic check_idle_window();
    int unsigned first_ready;
    bit          ready_seen;
    int unsigned payload_known;
    string       unknown;
    first_ready   = 0;
    ready_seen    = 0;
    payload_known = 0;
    for (int unsigned i = 0; i < idle_cycles; i++) begin
      @(negedge clk);
      unknown = unknown_controls();
      if (unknown != "") fail($sformatf("cycle %0d after reset: unknown%s", i, unknown));
      if (i == 0 && s_axis_tready !== '0)
        fail($sformatf("s_axis_tready %b in the first cycle after reset", s_axis_tready));
      if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0)
        fail($sformatf("cycle %0d after reset: a write leaves with idle inputs", i));
      if (m_axi_arvalid !== 1'b0)
        fail($sformatf("cycle %0d after reset: a read leaves with idle inputs", i));
      if (irq_cam !== '0 || irq_err !== 1'b0)
        fail($sformatf(
             "cycle %0d after reset: interrupt %b %b with idle inputs", i, irq_cam, irq_err));
      if (!ready_seen && s_axis_tready === '1) begin
        ready_seen  = 1;
        first_ready = i;
      end
      if (!payload_unknown) payload_known++;
      @(posedge clk);
    end
    if (ready_seen)
      $display(
          "[%0d] s_axis_tready high on every camera from cycle %0d after reset", cycle, first_ready
      );
    else $display("[%0d] s_axis_tready never high on every camera", cycle);
    $display("[%0d] payload outputs known in %0d of %0d idle cycles", cycle, payload_known,
             idle_cycles);
  endtask

  // One APB read after the idle window, to show that the register path left
  // reset with known state as well. Outputs are sampled between edges.
  task automatic read_id();
    int unsigned waited;
    @(posedge clk);
    paddr   <= REG_ID;
    psel    <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < 64);
    if (pready !== 1'b1) fail("APB read of ID never completes");
    else if (pslverr !== 1'b0 || prdata !== ID_VALUE)
      fail($sformatf("APB read of ID gives %h with pslverr %b", prdata, pslverr));
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("idle_cycles=%d", idle_cycles));
    if (reset_cycles < 2) reset_cycles = 2;
    rst_n = 1'b0;

    check_reset_window();
    rst_n <= 1'b1;
    check_idle_window();
    read_id();

    $display("[%0d] reset %0d cycles, idle %0d cycles, %0d errors", cycle, reset_cycles,
             idle_cycles, errors);
    if (errors == 0) $display("PASS gls_reset");
    else $display("FAIL gls_reset: %0d errors", errors);
    $finish;
  end

endmodule

// =============================================================================
// usk_tb_apb.sv : APB4 host with access checks
// =============================================================================

module usk_tb_apb (
    input  logic        clk,
    input  logic        rst_n,
    output logic [15:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int MAX_WAIT = 4;
  localparam int MAX_WAIT_SLOW = 16;

  semaphore lock = new(1);
  int       errors = 0;
  int       accesses = 0;
  logic     prev_rst_n = 1'b0;

  function void fail(string msg);
    errors++;
    $error("apb: %s", msg);
  endfunction

  // Requested bus state, applied by the one driver below
  logic [15:0] next_paddr = '0;
  logic        next_psel = 1'b0;
  logic        next_penable = 1'b0;
  logic        next_pwrite = 1'b0;
  logic [31:0] next_pwdata = '0;
  logic [ 3:0] next_pstrb = '0;
  logic [ 2:0] next_pprot = '0;

  initial begin
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // The access task only sets the requested state, and the bus follows it on
  // the falling edge. An access that ends and the next that starts in the same
  // time step then leave one value, whatever order the simulator gives their
  // updates, and the design still sees every change at the next rising edge.
  always @(negedge clk) begin
    paddr   <= next_paddr;
    psel    <= next_psel;
    penable <= next_penable;
    pwrite  <= next_pwrite;
    pwdata  <= next_pwdata;
    pstrb   <= next_pstrb;
    pprot   <= next_pprot;
  end

  // PREADY stays low through reset
  always @(posedge clk) begin
    prev_rst_n <= rst_n;
    if (!rst_n && !prev_rst_n && pready !== 1'b0) fail("PREADY not low in reset");
  end

  // Setup phase on the next edge, then access until PREADY
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    int limit;
    lock.get();
    next_paddr   = addr;
    next_pwrite  = write;
    next_pwdata  = write ? wdata : 32'h0;
    next_pstrb   = write ? strb : 4'h0;
    next_pprot   = 3'($urandom_range(7, 0));
    next_psel    = 1'b1;
    next_penable = 1'b0;
    @(posedge clk);
    next_penable = 1'b1;
    waits        = 0;
    do begin
      @(posedge clk);
      waits++;
    end while (!(pready === 1'b1) && waits <= MAX_WAIT_SLOW + 16);
    // Context sets and LUT_DATA writes are allowed the longer limit
    limit = (addr >= 16'h1000 && addr < 16'h2000) || (write && addr == 16'h0044) ?
        MAX_WAIT_SLOW : MAX_WAIT;
    if (waits > limit) fail($sformatf("access to %h took %0d cycles", addr, waits));
    rdata = prdata;
    err   = pslverr;
    if ($isunknown(pslverr)) fail($sformatf("PSLVERR unknown at %h", addr));
    if (!write && $isunknown(prdata)) fail($sformatf("PRDATA unknown at %h", addr));
    next_psel    = 1'b0;
    next_penable = 1'b0;
    accesses++;
    lock.put();
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    access (1, addr, data, 4'hf, unused, err);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit err);
    access (0, addr, 32'h0, 4'h0, data, err);
  endtask

  // Accesses that must answer OKAY
  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    bit err;
    write(addr, data, err);
    if (err) fail($sformatf("write %h to %h answered PSLVERR", data, addr));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) fail($sformatf("read of %h answered PSLVERR", addr));
  endtask

endmodule

// =============================================================================
// tb_csr_device.sv : register window model behind the internal bus
// =============================================================================

module tb_csr_device #(
    parameter logic [15:0] BASE = 16'h0000,
    parameter logic [15:0] SIZE = 16'h1000
) (
    input logic          clk,
    input logic          rst_n,
          usk_csr_if.dev csr,
    input int unsigned   latency
);

  logic        [31:0] storage  [logic [15:0]];
  int unsigned        waited;
  int unsigned        accesses;

  // A word at offset 0x24 within every 0x80 block answers an error, to stand
  // in for the unmapped words of a context set.
  function automatic bit mapped(input logic [15:0] addr);
    return (addr >= BASE) && (addr < BASE + SIZE) && (addr[6:0] != 7'h24);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.ack  <= 1'b0;
      csr.err  <= 1'b0;
      waited   <= 0;
      accesses <= 0;
      storage.delete();
    end else begin
      csr.ack <= 1'b0;
      csr.err <= 1'b0;
      if (csr.req && !csr.ack) begin
        if (waited >= latency) begin
          waited   <= 0;
          accesses <= accesses + 1;
          csr.ack  <= 1'b1;
          csr.err  <= !mapped(csr.addr);
          if (!csr.write) begin
            csr.rdata <= storage.exists(csr.addr) ? storage[csr.addr] : 32'h0;
          end else if (mapped(csr.addr)) begin
            storage[csr.addr] = csr.wdata;
          end
        end else begin
          waited <= waited + 1;
        end
      end
    end
  end

endmodule

// =============================================================================
// usk_regs_chk.sv : APB4 protocol and register bus checks
// =============================================================================

module usk_regs_chk
  import usk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [          31:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  ctx_req,
    input logic                  ctx_ack,
    input logic [CSR_ADDR_W-1:0] ctx_addr,
    input logic                  lut_req,
    input logic                  lut_ack,
    input logic [CSR_ADDR_W-1:0] lut_addr,
    input logic [   CAMERAS-1:0] irq_cam
);

  // Reset is taken as the flops sample it, because its current value
  // changes at the very edge that samples it, and a one-cycle reset would
  // then leave that edge checked against the state from before the reset.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  localparam int unsigned ACCESS_LIMIT = 4;
  localparam int unsigned SLOW_ACCESS_LIMIT = 16;

  logic slow_access;
  logic set_window;

  assign set_window  = paddr >= SET_BASE && paddr < SET_BASE + 16'h1000;
  assign slow_access = set_window || (pwrite && paddr == REG_LUT_DATA);

  default clocking @(posedge clk);
  endclocking

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !pready)
  else $error("usk_regs: PREADY high in reset");

  a_irq_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> irq_cam == '0)
  else $error("usk_regs: camera interrupt high in reset");

  // ===========================================================================
  // Host side
  // ===========================================================================
  a_enable_with_select :
  assert property (penable |-> psel)
  else $error("usk_regs: PENABLE without PSEL");

  a_setup_then_access :
  assert property (psel && !penable |=> psel && penable)
  else $error("usk_regs: setup phase not followed by access phase");

  a_access_stable :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("usk_regs: transfer changed before PREADY");

  // ===========================================================================
  // Block side
  // ===========================================================================
  a_ready_in_access :
  assert property (pready |-> psel && penable)
  else $error("usk_regs: PREADY outside an access phase");

  a_error_with_ready :
  assert property (pslverr |-> pready)
  else $error("usk_regs: PSLVERR without PREADY");

  a_access_bound :
  assert property (psel && penable && !$past(
      penable
  ) && !slow_access |-> ##[0:ACCESS_LIMIT-1] pready)
  else $error("usk_regs: access took more than four cycles");

  a_slow_access_bound :
  assert property (psel && penable && !$past(
      penable
  ) && slow_access |-> ##[0:SLOW_ACCESS_LIMIT-1] pready)
  else $error("usk_regs: context-set or LUT access took more than 16 cycles");

  // Context sets live in RAM without reset, so only their reads may be unknown
  a_read_known :
  assert property (pready && !pwrite && !set_window |-> !$isunknown(prdata))
  else $error("usk_regs: unknown read data");

  // ===========================================================================
  // Forwarded windows
  // ===========================================================================
  a_ctx_held :
  assert property (ctx_req && !ctx_ack |=> ctx_req && $stable(ctx_addr))
  else $error("usk_regs: context request dropped before ack");

  a_lut_held :
  assert property (lut_req && !lut_ack |=> lut_req && $stable(lut_addr))
  else $error("usk_regs: LUT request dropped before ack");

  a_one_window :
  assert property (!(ctx_req && lut_req))
  else $error("usk_regs: both windows requested");

  a_ctx_ack_once :
  assert property (ctx_req && ctx_ack |=> !ctx_req)
  else $error("usk_regs: context request held after ack");

  a_lut_ack_once :
  assert property (lut_req && lut_ack |=> !lut_req)
  else $error("usk_regs: LUT request held after ack");

endmodule

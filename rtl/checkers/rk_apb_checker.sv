// APB slave protocol, bound into rk_agent_regs
module rk_apb_checker #(
    parameter ADDR_W = 12,
    parameter DATA_W = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [DATA_W-1:0] pwdata,
    input logic [DATA_W-1:0] prdata,
    input logic              pready,
    input logic              pslverr
);

  logic setup;
  logic access;
  logic waiting;

  assign setup   = psel && !penable;
  assign access  = psel && penable;
  assign waiting = access && !pready;

  // Requester: every setup phase is followed by an access phase, and the
  // address, direction and write data hold until pready ends it
  psel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(psel))
  else $error("APB psel is unknown out of reset");

  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup || waiting |=> access)
  else $error("APB setup phase not followed by an access phase");

  access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access && $past(
      rst_n
  ) |-> $past(
      setup || waiting
  ))
  else $error("APB access phase without a setup phase");

  setup_held :
  assert property (@(posedge clk) disable iff (!rst_n) setup || waiting |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || $stable(
      pwdata
  )))
  else $error("APB address, direction or write data changed before the access ended");

  // Completer: pready and pslverr are sampled only in the access phase, and
  // this slave has no wait state
  response_known :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> !$isunknown(
      pready
  ) && !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else $error("APB response unknown in the access phase");

  no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> pready)
  else $error("APB access phase with a wait state");

endmodule

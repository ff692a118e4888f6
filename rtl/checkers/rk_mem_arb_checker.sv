// GPU memory arbiter: grants, R routing and the invalidation order
`include "rk_defs.vh"

module rk_mem_arb_checker #(
    parameter INVAL_COUNT_W = 9
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        handler_arvalid,
    input logic [                    `RK_MEM_ID_W-1:0] handler_arid,
    input logic                                        maint_arvalid,
    input logic [                    `RK_MEM_ID_W-1:0] maint_arid,
    input logic                                        maint_arready,
    input logic                                        arvalid,
    input logic                                        arready,
    input logic [                    `RK_MEM_ID_W-1:0] arid,
    input logic [                  `RK_AXI_ADDR_W-1:0] araddr,
    input logic                                        read_locked,
    input logic                                        read_last_maint,
    input logic                                        awvalid,
    input logic [                    `RK_MEM_ID_W-1:0] awid,
    input logic                                        rvalid,
    input logic                                        handler_rvalid,
    input logic                                        maint_rvalid,
    input logic                                        inval_valid,
    input logic                                        inval_ready,
    input logic [`RK_LINE_ADDR_W+`RK_INVAL_SIZE_W-1:0] inval_payload,
    input logic                                        inval_ack,
    input logic                                        maint_inval_take,
    input logic                                        maint_pending,
    input logic [                   INVAL_COUNT_W-1:0] maint_ahead,
    input logic [                   INVAL_COUNT_W-1:0] outstanding,
    input logic                                        handler_ack,
    input logic                                        maint_ack
);

  localparam ID_W = `RK_MEM_ID_W;

  rk_valid_ready_checker #(
      .WIDTH(ID_W + `RK_AXI_ADDR_W)
  ) u_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(arvalid),
      .ready(arready),
      .data ({arid, araddr})
  );

  rk_valid_ready_checker #(
      .WIDTH(`RK_LINE_ADDR_W + `RK_INVAL_SIZE_W)
  ) u_inval (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(inval_valid),
      .ready(inval_ready),
      .data (inval_payload)
  );

  handler_ids_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      (handler_arvalid |-> !handler_arid[ID_W-1]) and (awvalid |-> !awid[ID_W-1]))
  else $error("handler request with an ID of the maintenance engine");

  maint_id_high :
  assert property (@(posedge clk) disable iff (!rst_n) maint_arvalid |-> maint_arid[ID_W-1])
  else $error("maintenance engine read with a handler ID");

  // A grant the handler waits behind is never the engine's second in a row
  handler_waits_one_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      handler_arvalid && !read_locked && maint_arvalid && maint_arready |-> !read_last_maint)
  else $error("maintenance engine granted twice in a row while the handler waited");

  r_routed_once :
  assert property (@(posedge clk) disable iff (!rst_n) (handler_rvalid + maint_rvalid) == rvalid)
  else $error("R beat routed to %0d requesters", handler_rvalid + maint_rvalid);

  ack_expected :
  assert property (@(posedge clk) disable iff (!rst_n) inval_ack |-> outstanding != '0)
  else $error("invalidation acknowledged with none outstanding");

  ack_routed_once :
  assert property (@(posedge clk) disable iff (!rst_n) (handler_ack + maint_ack) == inval_ack)
  else $error("invalidation acknowledgement routed to %0d requesters", handler_ack + maint_ack);

  one_maint_invalidation :
  assert property (@(posedge clk) disable iff (!rst_n) maint_inval_take |-> !maint_pending)
  else $error("second page invalidation taken before the first was acknowledged");

  maint_inside_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) maint_pending |-> maint_ahead < outstanding)
  else
    $error(
        "engine invalidation %0d acknowledgements ahead of %0d outstanding",
        maint_ahead,
        outstanding
    );

  no_count_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding != '1)
  else $error("invalidation count saturated");

endmodule

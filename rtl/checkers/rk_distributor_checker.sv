// Response distributor rules at its ports: handshakes, bursts, per-ID order,
// and every waiter served exactly once
`include "rk_defs.vh"

module rk_distributor_checker (
    input logic                      clk,
    input logic                      rst_n,
    input logic [  `RK_AXI_ID_W-1:0] s_axi_rid,
    input logic [`RK_AXI_DATA_W-1:0] s_axi_rdata,
    input logic [`RK_AXI_RESP_W-1:0] s_axi_rresp,
    input logic                      s_axi_rlast,
    input logic                      s_axi_rvalid,
    input logic                      s_axi_rready,
    input logic [  `RK_AXI_ID_W-1:0] s_axi_bid,
    input logic [`RK_AXI_RESP_W-1:0] s_axi_bresp,
    input logic                      s_axi_bvalid,
    input logic                      s_axi_bready,
    input logic                      s_dat_ready,
    input logic                      s_rsp_ready,
    input logic                      wt_valid,
    input logic [  `RK_WAITER_W-1:0] wt_waiter,
    input logic                      wt_write,
    input logic [  `RK_AXI_ID_W-1:0] wt_id,
    input logic                      srv_valid,
    input logic [  `RK_WAITER_W-1:0] srv_waiter,
    input logic                      srv_write
);

  localparam int WAITERS = `RK_WAITERS;
  localparam int LISTS = 2 * `RK_AXI_IDS;
  localparam int LIST_W = `RK_AXI_ID_W + 1;

  // Handshakes
  rk_valid_ready_checker #(
      .WIDTH(`RK_AXI_ID_W + `RK_AXI_DATA_W + `RK_AXI_RESP_W + 1)
  ) u_r (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axi_rvalid),
      .ready(s_axi_rready),
      .data ({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast})
  );

  rk_valid_ready_checker #(
      .WIDTH(`RK_AXI_ID_W + `RK_AXI_RESP_W)
  ) u_b (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axi_bvalid),
      .ready(s_axi_bready),
      .data ({s_axi_bid, s_axi_bresp})
  );

  // Quiet in reset and in the cycle after, judged from the edge after the
  // first reset edge, since the state before it is unknown
  quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=>
      !s_axi_rvalid && !s_axi_bvalid && !s_dat_ready && !s_rsp_ready && !srv_valid)
  else $error("a port is active in reset or in the cycle after");

  // A burst keeps its ID until its last beat
  logic                    in_burst_reg;
  logic [`RK_AXI_ID_W-1:0] burst_id_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst_reg <= 1'b0;
    end else if (s_axi_rvalid && s_axi_rready) begin
      in_burst_reg <= !s_axi_rlast;
      burst_id_reg <= s_axi_rid;
    end
  end

  burst_not_interleaved :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axi_rvalid && in_burst_reg |-> s_axi_rid == burst_id_reg)
  else $error("R beat of ID %0d inside a burst of ID %0d", s_axi_rid, burst_id_reg);

  // Served once, in attach order per ID and channel
  logic        [WAITERS-1:0] live_reg;
  logic        [ LIST_W-1:0] list_of_reg [WAITERS];
  int unsigned               place_reg   [WAITERS];
  int unsigned               attached_reg[  LISTS];
  int unsigned               served_reg  [  LISTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= '0;
      for (int list = 0; list < LISTS; list++) begin
        attached_reg[list] <= 0;
        served_reg[list]   <= 0;
      end
    end else begin
      if (srv_valid) begin
        live_reg[srv_waiter] <= 1'b0;
        served_reg[list_of_reg[srv_waiter]] <= served_reg[list_of_reg[srv_waiter]] + 1;
      end
      if (wt_valid) begin
        live_reg[wt_waiter]    <= 1'b1;
        list_of_reg[wt_waiter] <= {wt_write, wt_id};
        place_reg[wt_waiter]   <= attached_reg[{wt_write, wt_id}];
        attached_reg[{wt_write, wt_id}] <= attached_reg[{wt_write, wt_id}] + 1;
      end
    end
  end

  attach_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && wt_valid |-> !live_reg[wt_waiter])
  else $error("waiter %0d attached while still live", wt_waiter);

  served_once :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && srv_valid |-> live_reg[srv_waiter])
  else $error("waiter %0d served but not live", srv_waiter);

  served_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && srv_valid |-> srv_write == list_of_reg[srv_waiter][LIST_W-1])
  else $error("waiter %0d served on the wrong channel", srv_waiter);

  served_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && srv_valid |-> place_reg[srv_waiter] == served_reg[list_of_reg[srv_waiter]])
  else $error("waiter %0d served out of order on its ID", srv_waiter);

endmodule

// Credit return for one inbound fabric buffer
//
// After reset we owe the sender the whole buffer, and afterwards one credit
// for every entry released. The debt drains at one pulse a cycle.
module rk_fabric_credit_return #(
    parameter DEPTH = 16
) (
    input  wire clk,
    input  wire rst_n,
    input  wire release_entry,
    output wire credit
);

  localparam OWED_W = $clog2(DEPTH + 1);
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [OWED_W-1:0] FULL_BUFFER = DEPTH_VALUE[OWED_W-1:0];

  reg  [OWED_W-1:0] owed_reg;
  reg  [OWED_W-1:0] owed_next;
  reg               credit_reg;
  wire              pulse;

  assign pulse = (owed_reg != {OWED_W{1'b0}});

  always @(*) begin
    owed_next = owed_reg;
    if (pulse && !release_entry) begin
      owed_next = owed_reg - 1'b1;
    end else if (!pulse && release_entry) begin
      owed_next = owed_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg   <= FULL_BUFFER;
      credit_reg <= 1'b0;
    end else begin
      owed_reg   <= owed_next;
      credit_reg <= pulse;
    end
  end

  assign credit = credit_reg;

endmodule

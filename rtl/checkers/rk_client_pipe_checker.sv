// Client pipeline invariants, bound into rk_client_pipe
`include "rk_defs.vh"

module rk_client_pipe_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       s1_lookup,
    input logic [7:0] hit_vector,
    input logic       ans_push,
    input logic [3:0] ans_count,
    input logic       crsp_push,
    input logic [2:0] crsp_count,
    input logic       sdat_push,
    input logic [1:0] sdat_count,
    input logic       retry_push,
    input logic [2:0] retry_count,
    input logic       mshr_alloc,
    input logic       mshr_free_any,
    input logic       wb_alloc,
    input logic       wb_free_any,
    input logic       s2_set_match_s1,
    input logic [2:0] s1_op,
    input logic [2:0] s2_op,
    input logic       snoop_waiting,
    input logic       snoop_taken,
    input logic       complete_taken,
    input logic       slot_read
);

  localparam SNOOP_WAIT_LIMIT = 5;

  // No line sits valid in two ways of its set
  single_owner :
  assert property (@(posedge clk) disable iff (!rst_n) s1_lookup |-> $onehot0(hit_vector))
  else $error("line valid in two ways: %b", hit_vector);

  answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) ans_push |-> ans_count < 4'd9)
  else $error("answer pushed into a full queue");

  response_room :
  assert property (@(posedge clk) disable iff (!rst_n) crsp_push |-> crsp_count < 3'd4)
  else $error("fabric response pushed into a full queue");

  snoop_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) sdat_push |-> sdat_count < 2'd2)
  else $error("snoop data pushed into a full queue");

  retry_room :
  assert property (@(posedge clk) disable iff (!rst_n) retry_push |-> retry_count < 3'd4)
  else $error("read retried into a full queue");

  miss_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_alloc |-> mshr_free_any)
  else $error("miss allocated with no free entry");

  writeback_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) wb_alloc |-> wb_free_any)
  else $error("victim moved to a full writeback buffer");

  localparam [2:0] OP_READ = 3'd1;
  localparam [2:0] OP_WRITE = 3'd2;
  localparam [2:0] OP_SNOOP = 3'd3;

  // Operations of one set in stages 1 and 2: a read behind a read or a snoop,
  // or a write behind a read or a write
  logic pair_allowed;

  assign pair_allowed = ((s1_op == OP_READ) && (s2_op inside {OP_READ, OP_SNOOP})) ||
      ((s1_op == OP_WRITE) && (s2_op inside {OP_READ, OP_WRITE}));

  set_interlock :
  assert property (@(posedge clk) disable iff (!rst_n) s2_set_match_s1 |-> pair_allowed)
  else $error("operations %0d and %0d of one set in stages 1 and 2", $sampled(s1_op), $sampled(s2_op));

  // A write-miss completion reads its slot in stage 1 and uses the data until
  // stage 3, so no slot read may follow it in the next cycle
  slot_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_read |=> !slot_read)
  else $error("write slot read again before the completion ahead used it");

  // Cycles a snoop has waited with room for its pushes, counted afresh after
  // each completion, which goes first
  logic [2:0] snoop_wait_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || !snoop_waiting || snoop_taken || complete_taken) begin
      snoop_wait_reg <= 3'd0;
    end else if (snoop_wait_reg != 3'd7) begin
      snoop_wait_reg <= snoop_wait_reg + 3'd1;
    end
  end

  // Write merges never hold a snoop back for long
  snoop_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) snoop_wait_reg <= SNOOP_WAIT_LIMIT)
  else $error("snoop waited %0d cycles with room for its answer", $sampled(snoop_wait_reg));

endmodule

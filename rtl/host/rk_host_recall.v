// Recall path of the host agent
//
// A Recall from the device takes the entry named by its tag, which first
// waits until every proxy answer that reached the agent before it has been
// delivered to the home, then sends a fabric RecallLine for each line of its
// mask. When every line is done, it waits for the proxy writes to its region
// that were not yet done, and sends RecallAck. After a reset of either agent
// we drop the recalls, deliver what was received, have the home flush the
// device range, and send DeviceFlushDone once its writes are done.
`include "rk_defs.vh"

module rk_host_recall #(
    parameter RECALLS = `RK_HOST_RECALLS,
    parameter TAGS    = `RK_PROXY_TAGS
) (
    input wire clk,
    input wire rst_n,
    input wire link_up,
    input wire link_down,

    // Recalls from the link's SNP channel
    input  wire                  s_snp_valid,
    output wire                  s_snp_ready,
    input  wire [`RK_SLOT_W-1:0] s_snp_header,

    // Proxy answers: headers arrived on the link, taken by the proxy, delivered to the home
    input wire [`RK_SLOT_COUNT_W-1:0] rx_dat_headers,
    input wire [`RK_SLOT_COUNT_W-1:0] rx_rsp_headers,
    input wire                        dat_taken,
    input wire                        dat_kept,
    input wire                        rsp_taken,
    input wire                        rsp_kept,
    input wire                        dat_delivered,
    input wire                        rsp_delivered,

    // Fabric port recall side
    output wire                        m_recall_valid,
    input  wire                        m_recall_ready,
    output wire [`RK_RECALL_TAG_W-1:0] m_recall_tag,
    output wire [ `RK_LINE_ADDR_W-1:0] m_recall_line,
    input  wire                        s_recall_done_valid,
    input  wire [`RK_RECALL_TAG_W-1:0] s_recall_done_tag,
    input  wire [ `RK_LINE_ADDR_W-1:0] s_recall_done_line,
    input  wire                        s_flush_done_valid,

    // DevFlushReq to the home
    output wire flush_req_valid,
    input  wire flush_req_ready,

    // Proxy writes not yet done
    output wire [`RK_REGION_ADDR_W-1:0] cam_region,
    input  wire [             TAGS-1:0] cam_writes,
    input  wire [             TAGS-1:0] pending_writes,
    input  wire [             TAGS-1:0] write_done_now,

    // RecallAck and DeviceFlushDone on the link's RSP channel
    output wire                  m_rsp_valid,
    input  wire                  m_rsp_ready,
    output wire [`RK_SLOT_W-1:0] m_rsp_header,

    output wire                       stat_recall_rx,
    output wire                       stat_recall_line,
    output wire [`RK_HOST_RECALL_W:0] recalls_in_flight,
    output wire                       filter_flushing,
    output wire                       evt_protocol_error
);

  localparam ENTRY_W = `RK_HOST_RECALL_W;
  localparam COUNT_W = `RK_ANSWER_COUNT_W;
  localparam OFFSET_W = `RK_LINE_ADDR_W - `RK_REGION_ADDR_W;
  localparam LINES = `RK_REGION_LINES;
  localparam [RECALLS-1:0] ONE = {{(RECALLS - 1) {1'b0}}, 1'b1};
  localparam [COUNT_W-1:0] ZERO_COUNT = {COUNT_W{1'b0}};

  // Entry states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] IDLE = 3'd0;
  localparam [STATE_W-1:0] ANSWERS = 3'd1;
  localparam [STATE_W-1:0] LINES_OUT = 3'd2;
  localparam [STATE_W-1:0] WRITES = 3'd3;
  localparam [STATE_W-1:0] ACK = 3'd4;
  localparam [STATE_W-1:0] ORPHAN = 3'd5;

  // Device flush states
  localparam FLUSH_W = 3;
  localparam [FLUSH_W-1:0] FLUSH_IDLE = 3'd0;
  localparam [FLUSH_W-1:0] FLUSH_DRAIN = 3'd1;
  localparam [FLUSH_W-1:0] FLUSH_REQUEST = 3'd2;
  localparam [FLUSH_W-1:0] FLUSH_HOME = 3'd3;
  localparam [FLUSH_W-1:0] FLUSH_WRITES = 3'd4;
  localparam [FLUSH_W-1:0] FLUSH_DONE = 3'd5;

  function [ENTRY_W-1:0] encode;
    input [RECALLS-1:0] onehot;
    integer bit_index;
    integer position;
    begin
      encode = {ENTRY_W{1'b0}};
      for (bit_index = 0; bit_index < ENTRY_W; bit_index = bit_index + 1) begin
        for (position = 0; position < RECALLS; position = position + 1) begin
          if (position[bit_index]) begin
            encode[bit_index] = encode[bit_index] | onehot[position];
          end
        end
      end
    end
  endfunction

  function [OFFSET_W-1:0] first_line;
    input [LINES-1:0] lines;
    integer position;
    begin
      first_line = {OFFSET_W{1'b0}};
      for (position = LINES - 1; position >= 0; position = position - 1) begin
        if (lines[position]) begin
          first_line = position[OFFSET_W-1:0];
        end
      end
    end
  endfunction

  function [COUNT_W-1:0] count_down;
    input [COUNT_W-1:0] count;
    input step;
    begin
      count_down = (step && count != ZERO_COUNT) ? count - 1'b1 : count;
    end
  endfunction

  wire link_open = link_up && !link_down;
  reg  link_down_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_down_last_reg <= 1'b0;
    end else begin
      link_down_last_reg <= link_down;
    end
  end

  // Answers owed to the home
  //
  // Headers still in the link's receive buffers are counted apart from those
  // the proxy holds, because link_down throws the first kind away. We clear
  // the link's share in the link_down cycle and the one after, when the
  // buffers may still offer their last packet.
  reg [COUNT_W-1:0] link_dat_reg;
  reg [COUNT_W-1:0] link_rsp_reg;
  reg [COUNT_W-1:0] held_dat_reg;
  reg [COUNT_W-1:0] held_rsp_reg;
  wire link_clear = link_down || link_down_last_reg;
  wire [COUNT_W-1:0] link_dat_sum = link_dat_reg + {{(COUNT_W - `RK_SLOT_COUNT_W) {1'b0}}, rx_dat_headers};
  wire [COUNT_W-1:0] link_rsp_sum = link_rsp_reg + {{(COUNT_W - `RK_SLOT_COUNT_W) {1'b0}}, rx_rsp_headers};
  wire [COUNT_W-1:0] link_dat_next = link_clear ? ZERO_COUNT : count_down(link_dat_sum, dat_taken);
  wire [COUNT_W-1:0] link_rsp_next = link_clear ? ZERO_COUNT : count_down(link_rsp_sum, rsp_taken);
  wire [COUNT_W-1:0] held_dat_next = held_dat_reg + dat_kept - dat_delivered;
  wire [COUNT_W-1:0] held_rsp_next = held_rsp_reg + rsp_kept - rsp_delivered;
  reg [COUNT_W-1:0] owed_dat_reg;
  reg [COUNT_W-1:0] owed_rsp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_dat_reg <= ZERO_COUNT;
      link_rsp_reg <= ZERO_COUNT;
      held_dat_reg <= ZERO_COUNT;
      held_rsp_reg <= ZERO_COUNT;
    end else begin
      link_dat_reg <= link_dat_next;
      link_rsp_reg <= link_rsp_next;
      held_dat_reg <= held_dat_next;
      held_rsp_reg <= held_rsp_next;
    end
  end

  // The owed counts reach a new entry a cycle after its Recall, together
  // with that cycle's deliveries, to keep the input adders off the entries.
  always @(posedge clk) begin
    owed_dat_reg <= link_dat_next + held_dat_next;
    owed_rsp_reg <= link_rsp_next + held_rsp_next;
  end

  // Entries
  reg [STATE_W-1:0] state_reg[0:RECALLS-1];
  reg [`RK_REGION_ADDR_W-1:0] region_reg[0:RECALLS-1];
  reg [LINES-1:0] issue_reg[0:RECALLS-1];
  reg [LINES-1:0] outstanding_reg[0:RECALLS-1];
  reg [COUNT_W-1:0] dat_wait_reg[0:RECALLS-1];
  reg [COUNT_W-1:0] rsp_wait_reg[0:RECALLS-1];
  reg [TAGS-1:0] writes_reg[0:RECALLS-1];
  reg [RECALLS-1:0] complete_pick_reg;
  integer entry;
  integer group;

  // Recall intake
  wire [`RK_TAG_W-1:0] snp_tag = s_snp_header[`RK_HDR_TAG];
  wire [ENTRY_W-1:0] snp_entry = snp_tag[ENTRY_W-1:0];
  wire [`RK_LINE_ADDR_W-1:0] snp_line = s_snp_header[`RK_HDR_LINE];
  wire unused_snp_fields = &{1'b0, s_snp_header[`RK_HDR_ZERO_HIGH], s_snp_header[`RK_HDR_PARTIAL],
                             s_snp_header[`RK_HDR_ZERO_LOW], s_snp_header[`RK_HDR_ERR],
                             snp_line[OFFSET_W-1:0], s_recall_done_line[`RK_LINE_ADDR_W-1:OFFSET_W]};
  wire                    snp_recall = (s_snp_header[`RK_HDR_OPCODE] == `RK_OP_RECALL) &&
      (snp_tag[`RK_TAG_W-1:ENTRY_W] == {(`RK_TAG_W - ENTRY_W) {1'b0}});
  wire snp_entry_idle = (state_reg[snp_entry] == IDLE);
  wire snp_take;

  // A recall whose entry is still draining an abandoned recall waits for it.
  // Nothing is taken in the link_down cycle, since the device has dropped it.
  assign s_snp_ready = !link_down && (!snp_recall || snp_entry_idle);
  assign snp_take = s_snp_valid && s_snp_ready && snp_recall;
  assign evt_protocol_error = s_snp_valid && s_snp_ready && !snp_recall;
  assign stat_recall_rx = snp_take;

  // RecallLine issue
  //
  // The round robin picks an entry into a pick register, and the next cycle
  // sends that entry's lowest line. An entry with one line left is kept out
  // of the pick while it sits in the register, so it is never sent twice.
  reg pick_valid_reg;
  reg [RECALLS-1:0] pick_reg;
  reg [LINES-1:0] first_line_bit[0:RECALLS-1];
  reg [RECALLS-1:0] last_line;
  reg [RECALLS-1:0] issue_request;
  reg [RECALLS-1:0] complete_request;
  reg [RECALLS-1:0] ack_request;
  reg [RECALLS-1:0] busy_entries;
  reg [LINES-1:0] issue_line_bit;
  reg recall_valid_reg;
  reg [ENTRY_W-1:0] recall_entry_reg;
  reg [`RK_LINE_ADDR_W-1:0] recall_line_reg;
  wire [RECALLS-1:0] issue_grant;
  wire [ENTRY_W-1:0] issue_grant_entry;
  reg [ENTRY_W-1:0] pick_entry_reg;
  wire issue_any = (issue_request != {RECALLS{1'b0}});
  wire issue_load = pick_valid_reg && (!recall_valid_reg || m_recall_ready);
  wire pick_load = !pick_valid_reg || issue_load;
  wire [ENTRY_W-1:0] issue_entry = pick_entry_reg;
  wire [OFFSET_W-1:0] issue_offset = first_line(issue_line_bit);
  wire [RECALLS-1:0] issue_sent = issue_load ? pick_reg : {RECALLS{1'b0}};

  always @(*) begin
    issue_line_bit = {LINES{1'b0}};
    for (entry = 0; entry < RECALLS; entry = entry + 1) begin
      first_line_bit[entry] = issue_reg[entry] & (~issue_reg[entry] + 1'b1);
      last_line[entry] = (issue_reg[entry] == first_line_bit[entry]);
      issue_request[entry] = (state_reg[entry] == LINES_OUT) &&
          (issue_reg[entry] != {LINES{1'b0}}) && !(pick_reg[entry] && last_line[entry]);
      complete_request[entry] = (state_reg[entry] == LINES_OUT) && !complete_pick_reg[entry] &&
          (issue_reg[entry] == {LINES{1'b0}}) && (outstanding_reg[entry] == {LINES{1'b0}});
      ack_request[entry] = (state_reg[entry] == ACK);
      busy_entries[entry] = (state_reg[entry] != IDLE);
      if (pick_reg[entry]) begin
        issue_line_bit = issue_line_bit | first_line_bit[entry];
      end
    end
  end

  // Two levels of eight entries, so no carry runs over all 32
  rk_proxy_pick #(
      .TAGS (RECALLS),
      .GROUP(8)
  ) u_issue_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (issue_request),
      .advance    (issue_any && pick_load),
      .grant      (issue_grant),
      .grant_index(issue_grant_entry)
  );

  // The pick register is cleared at link_down, with the lines it names
  always @(posedge clk) begin
    if (!rst_n || link_down) begin
      pick_valid_reg <= 1'b0;
      pick_reg <= {RECALLS{1'b0}};
    end else if (pick_load) begin
      pick_valid_reg <= issue_any;
      pick_reg <= issue_grant;
    end
  end

  always @(posedge clk) begin
    if (pick_load) begin
      pick_entry_reg <= issue_grant_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      recall_valid_reg <= 1'b0;
    end else if (issue_load) begin
      recall_valid_reg <= 1'b1;
    end else if (m_recall_ready) begin
      recall_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue_load) begin
      recall_entry_reg <= issue_entry;
      recall_line_reg  <= {region_reg[issue_entry], issue_offset};
    end
  end

  assign m_recall_valid = recall_valid_reg;
  assign m_recall_tag = recall_entry_reg;
  assign m_recall_line = recall_line_reg;
  assign stat_recall_line = recall_valid_reg && m_recall_ready;

  // Lines done
  //
  // One entry a cycle is picked into a register, and the next cycle it looks
  // up its region's writes and takes the copy. The load of the copy is held
  // in WRITE_GROUPS equal registers, each driving a quarter of the tags, and
  // they are marked keep because synthesis would otherwise join them.
  localparam WRITE_GROUPS = 4;
  localparam GROUP_TAGS = TAGS / WRITE_GROUPS;
  reg [ENTRY_W-1:0] complete_entry_reg;
  (* keep *) reg [RECALLS-1:0] writes_load_reg[0:WRITE_GROUPS-1];
  wire [RECALLS-1:0] complete_grant = complete_request & (~complete_request + ONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      complete_pick_reg <= {RECALLS{1'b0}};
      for (group = 0; group < WRITE_GROUPS; group = group + 1) begin
        writes_load_reg[group] <= {RECALLS{1'b0}};
      end
    end else begin
      complete_pick_reg <= complete_grant;
      for (group = 0; group < WRITE_GROUPS; group = group + 1) begin
        writes_load_reg[group] <= complete_grant;
      end
    end
  end

  always @(posedge clk) begin
    complete_entry_reg <= encode(complete_grant);
  end

  assign cam_region = region_reg[complete_entry_reg];

  // RecallAck and DeviceFlushDone
  reg [FLUSH_W-1:0] flush_state_reg;
  reg rsp_valid_reg;
  reg [`RK_SLOT_W-1:0] rsp_header_reg;
  wire [RECALLS-1:0] ack_grant = ack_request & (~ack_request + ONE);
  wire ack_any = (ack_request != {RECALLS{1'b0}});
  wire [ENTRY_W-1:0] ack_entry = encode(ack_grant);
  wire flush_done_due = (flush_state_reg == FLUSH_DONE);
  wire rsp_load = link_open && (!rsp_valid_reg || m_rsp_ready) && (flush_done_due || ack_any);
  wire ack_sent = rsp_load && !flush_done_due;
  wire flush_done_sent = rsp_load && flush_done_due;
  reg [`RK_SLOT_W-1:0] rsp_header_next;

  always @(*) begin
    rsp_header_next = {`RK_SLOT_W{1'b0}};
    if (flush_done_due) begin
      rsp_header_next[`RK_HDR_OPCODE] = `RK_OP_DEVICE_FLUSH_DONE;
    end else begin
      rsp_header_next[`RK_HDR_OPCODE] = `RK_OP_RECALL_ACK;
      rsp_header_next[`RK_HDR_TAG] = {{(`RK_TAG_W - ENTRY_W) {1'b0}}, ack_entry};
      rsp_header_next[`RK_HDR_LINE] = {region_reg[ack_entry], {OFFSET_W{1'b0}}};
    end
  end

  // A header offered to the link port stays offered across link_down until
  // it is taken, and the link port drops it. One loaded but not yet offered
  // is dropped here.
  reg  rsp_held_reg;
  wire rsp_held_next = m_rsp_valid && !m_rsp_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_held_reg <= 1'b0;
    end else begin
      rsp_held_reg <= rsp_held_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else if (link_down) begin
      rsp_valid_reg <= rsp_held_next;
    end else if (rsp_load) begin
      rsp_valid_reg <= 1'b1;
    end else if (m_rsp_valid && m_rsp_ready) begin
      rsp_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rsp_load) begin
      rsp_header_reg <= rsp_header_next;
    end
  end

  assign m_rsp_valid  = rsp_valid_reg && (link_open || rsp_held_reg);
  assign m_rsp_header = rsp_header_reg;

  // Entry updates
  wire [RECALLS-1:0] done_onehot = s_recall_done_valid ? (ONE << s_recall_done_tag) :
      {RECALLS{1'b0}};
  wire [LINES-1:0] done_line_bit = {{(LINES - 1) {1'b0}}, 1'b1} << s_recall_done_line[OFFSET_W-1:0];
  wire [RECALLS-1:0] snp_onehot = snp_take ? (ONE << snp_entry) : {RECALLS{1'b0}};
  reg [RECALLS-1:0] owed_load_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_load_reg <= {RECALLS{1'b0}};
    end else begin
      owed_load_reg <= snp_onehot;
    end
  end

  // Entry data, without reset, since each state loads what it reads
  always @(posedge clk) begin
    for (entry = 0; entry < RECALLS; entry = entry + 1) begin
      if (snp_onehot[entry]) begin
        region_reg[entry] <= snp_line[`RK_LINE_ADDR_W-1:OFFSET_W];
      end

      if (owed_load_reg[entry]) begin
        dat_wait_reg[entry] <= count_down(owed_dat_reg, dat_delivered);
        rsp_wait_reg[entry] <= count_down(owed_rsp_reg, rsp_delivered);
      end else begin
        dat_wait_reg[entry] <= count_down(dat_wait_reg[entry], dat_delivered);
        rsp_wait_reg[entry] <= count_down(rsp_wait_reg[entry], rsp_delivered);
      end

      for (group = 0; group < WRITE_GROUPS; group = group + 1) begin
        if (writes_load_reg[group][entry]) begin
          writes_reg[entry][group*GROUP_TAGS+:GROUP_TAGS] <= cam_writes[group*GROUP_TAGS+:GROUP_TAGS];
        end else begin
          writes_reg[entry][group*GROUP_TAGS+:GROUP_TAGS] <=
              writes_reg[entry][group*GROUP_TAGS+:GROUP_TAGS] &
              ~write_done_now[group*GROUP_TAGS+:GROUP_TAGS];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < RECALLS; entry = entry + 1) begin
      if (!rst_n) begin
        state_reg[entry] <= IDLE;
        issue_reg[entry] <= {LINES{1'b0}};
        outstanding_reg[entry] <= {LINES{1'b0}};
      end else begin
        // Lines sent and done
        if (issue_sent[entry]) begin
          issue_reg[entry] <= issue_reg[entry] & ~first_line_bit[entry];
        end
        outstanding_reg[entry] <= (outstanding_reg[entry] &
            ~(done_onehot[entry] ? done_line_bit : {LINES{1'b0}})) |
            (issue_sent[entry] ? first_line_bit[entry] : {LINES{1'b0}});

        case (state_reg[entry])
          ANSWERS: begin
            if (!owed_load_reg[entry] && dat_wait_reg[entry] == ZERO_COUNT &&
                rsp_wait_reg[entry] == ZERO_COUNT) begin
              state_reg[entry] <= LINES_OUT;
            end
          end
          LINES_OUT: begin
            if (complete_pick_reg[entry]) begin
              state_reg[entry] <= WRITES;
            end
          end
          WRITES: begin
            if (writes_reg[entry] == {TAGS{1'b0}}) begin
              state_reg[entry] <= ACK;
            end
          end
          ACK: begin
            if (ack_sent && ack_entry == entry[ENTRY_W-1:0]) begin
              state_reg[entry] <= IDLE;
            end
          end
          ORPHAN: begin
            if (outstanding_reg[entry] == {LINES{1'b0}}) begin
              state_reg[entry] <= IDLE;
            end
          end
          default: begin
            if (snp_onehot[entry]) begin
              state_reg[entry] <= ANSWERS;
              issue_reg[entry] <= s_snp_header[`RK_HDR_MASK];
            end
          end
        endcase

        // The device dropped its recalls: lines already asked for still get RecallDone
        if (link_down) begin
          issue_reg[entry] <= {LINES{1'b0}};
          if (state_reg[entry] != IDLE) begin
            state_reg[entry] <= (outstanding_reg[entry] != {LINES{1'b0}} || issue_sent[entry]) ?
                ORPHAN : IDLE;
          end
        end
      end
    end
  end

  // Entries in use
  reg [ENTRY_W:0] in_flight_reg;
  reg [ENTRY_W:0] in_flight_count;

  always @(*) begin
    in_flight_count = {(ENTRY_W + 1) {1'b0}};
    for (entry = 0; entry < RECALLS; entry = entry + 1) begin
      in_flight_count = in_flight_count + {{ENTRY_W{1'b0}}, busy_entries[entry]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= {(ENTRY_W + 1) {1'b0}};
    end else begin
      in_flight_reg <= in_flight_count;
    end
  end

  assign recalls_in_flight = in_flight_reg;

  // Device flush
  //
  // Every link_down starts a flush, the pulse at the end of our own reset
  // included. At power-on the device's filter is untrusted too, and we
  // cannot tell that from a reset of the host agent alone.
  reg  [COUNT_W-1:0] flush_dat_reg;
  reg  [COUNT_W-1:0] flush_rsp_reg;
  reg  [        1:0] flush_owed_reg;
  reg  [   TAGS-1:0] flush_writes_reg;
  wire               device_reset = link_down;
  wire               flush_req_sent = flush_req_valid && flush_req_ready;

  // With three DevFlushReq unanswered the next one waits for an answer.
  // A fourth would wrap the count and take an old answer for its own.
  localparam [1:0] OWED_FULL = 2'd3;

  assign flush_req_valid = (flush_state_reg == FLUSH_REQUEST) && (flush_owed_reg != OWED_FULL);
  assign filter_flushing = (flush_state_reg != FLUSH_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_owed_reg  <= 2'd0;
      flush_state_reg <= FLUSH_IDLE;
    end else begin
      flush_owed_reg <= flush_owed_reg + {1'b0, flush_req_sent} - {1'b0, s_flush_done_valid};

      if (device_reset) begin
        flush_state_reg <= FLUSH_DRAIN;
        flush_dat_reg   <= held_dat_next;
        flush_rsp_reg   <= held_rsp_next;
      end else begin
        case (flush_state_reg)
          FLUSH_DRAIN: begin
            flush_dat_reg <= count_down(flush_dat_reg, dat_delivered);
            flush_rsp_reg <= count_down(flush_rsp_reg, rsp_delivered);
            if (flush_dat_reg == ZERO_COUNT && flush_rsp_reg == ZERO_COUNT) begin
              flush_state_reg <= FLUSH_REQUEST;
            end
          end
          FLUSH_REQUEST: begin
            if (flush_req_sent) begin
              flush_state_reg <= FLUSH_HOME;
            end
          end
          FLUSH_HOME: begin
            // An earlier DevFlushReq may still be answered first
            if (s_flush_done_valid && flush_owed_reg == 2'd1) begin
              flush_writes_reg <= pending_writes;
              flush_state_reg  <= FLUSH_WRITES;
            end
          end
          FLUSH_WRITES: begin
            flush_writes_reg <= flush_writes_reg & ~write_done_now;
            if (flush_writes_reg == {TAGS{1'b0}}) begin
              flush_state_reg <= FLUSH_DONE;
            end
          end
          FLUSH_DONE: begin
            if (flush_done_sent) begin
              flush_state_reg <= FLUSH_IDLE;
            end
          end
          default: begin
            flush_state_reg <= FLUSH_IDLE;
          end
        endcase
      end
    end
  end

endmodule

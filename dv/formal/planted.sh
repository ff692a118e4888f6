#!/bin/sh
# Deliberate test bugs: each job must fail on a one-line fault in a copy of the RTL.
# Usage: dv/formal/planted.sh BUILD_DIR
set -u
mkdir -p "${1:-build}"
build=$(cd "${1:-build}" && pwd)/formal/planted
here=$(cd "$(dirname "$0")" && pwd)
failures=0

# The assertion named in the log. Where ABC's trace does not read back, its
# bounded search gives only the frame of a failure, so the job is run again
# with smtbmc to that depth to name it.
failed_assertion() {
    dir=$1 job=$2
    frame=$(grep -o "was asserted in frame [0-9]*" "$dir/sby.log" | grep -o "[0-9]*$")
    if [ -n "$frame" ] && ! grep -q "failed assertion" "$dir/sby.log"; then
        sed -e "s|^abc bmc3|smtbmc yices|" -e "s|^depth .*|depth $((frame + 1))|" \
            "$dir/$job.sby" > "$dir/${job}_named.sby"
        (cd "$here" && timeout 600 sby -f -d "$dir/named" "$dir/${job}_named.sby" >> "$dir/sby.log" 2>&1)
    fi
    grep -o "failed assertion [^ ]*" "$dir/sby.log" | head -1
}

# name, job, file, old text, new text, and "induction" for a job whose base
# case from reset cannot reach the fault, which must then fail its induction
# step on a named assertion
plant() {
    name=$1 job=$2 file=$3 old=$4 new=$5 check=${6:-bmc}
    case " ${PLANTS:-$name} " in *" $name "*) ;; *) return ;; esac
    dir=$build/$name
    rm -rf "$dir"
    mkdir -p "$dir/rtl"
    copy=$dir/rtl/$(basename "$file")
    python3 - "$here/../../$file" "$copy" "$old" "$new" <<'PY' || { echo "planted $name: text not found once"; failures=$((failures + 1)); return; }
import sys
source, copy, old, new = sys.argv[1:]
text = open(source).read()
if text.count(old) != 1:
    sys.exit(1)
open(copy, "w").write(text.replace(old, new))
PY
    if [ "$check" = induction ]; then
        sed -e "s|^\.\./\.\./$file\$|$copy|" "$here/$job.sby" > "$dir/$job.sby"
        (cd "$here" && timeout 600 sby -f -d "$dir/run" "$dir/$job.sby" > "$dir/sby.log" 2>&1)
        status=$(cat "$dir/run/status" 2>/dev/null)
        failed=$(grep -o "Assert failed in [^ ]*: [^ ]*" "$dir/sby.log" | head -1)
        case "$status" in
            PASS* | "") echo "planted $name ($job): not caught (${status:-no status})"; failures=$((failures + 1)) ;;
            *) if grep -q "induction.*failed\|Assert failed" "$dir/sby.log"; then
                   echo "planted $name ($job): caught in the induction step, ${failed#Assert failed in }"
               else
                   echo "planted $name ($job): not caught ($status)"; failures=$((failures + 1))
               fi ;;
        esac
        return
    fi

    # A proof job becomes a bounded search of 24 steps with smtbmc in place of
    # PDR, since its traces read back where PDR's sometimes do not. The helper
    # invariants of an induction proof are left out, so that the failure names
    # a property. A bounded job keeps its own depth and engine.
    if grep -q "^mode prove" "$here/$job.sby"; then
        sed -e "s|^\.\./\.\./$file\$|$copy|" -e "/^depth /d" -e "s|^mode prove|mode bmc\ndepth 24|" \
            -e "s|^abc pdr|smtbmc yices|" -e "s|-G HELPERS=1|-G HELPERS=0|" "$here/$job.sby" > "$dir/$job.sby"
    else
        sed -e "s|^\.\./\.\./$file\$|$copy|" "$here/$job.sby" > "$dir/$job.sby"
    fi
    (cd "$here" && timeout 600 sby -f -d "$dir/run" "$dir/$job.sby" > "$dir/sby.log" 2>&1)
    status=$(cat "$dir/run/status" 2>/dev/null)
    # ABC's bounded search finds a failure but its trace does not always
    # read back, which ends the job in ERROR after the engine's FAIL
    if grep -q "returned FAIL" "$dir/sby.log"; then
        status=FAIL
    fi
    case "$status" in
        FAIL*) echo "planted $name ($job): caught, $(failed_assertion "$dir" "$job")" ;;
        *) echo "planted $name ($job): not caught (${status:-no status})"; failures=$((failures + 1)) ;;
    esac
}

plant link_deliver_any_seq link rtl/link/rk_link_rx.v \
    "wire deliver = flit_taken && word_sequenced && seq_expected;" \
    "wire deliver = flit_taken && word_sequenced;"

plant recall_rsp_ignored recall_order rtl/device/rk_recall_table.v \
    "if (passed_vector[tracker]) begin" "if (dat_passed[tracker]) begin"
plant recall_no_latch recall_order rtl/device/rk_recall_table.v \
    "dat_clear_reg[tracker] <= dat_passed[tracker];" "dat_clear_reg[tracker] <= 1'b0;"
plant recall_done_all recall_done rtl/device/rk_recall_table.v \
    "if (done_load && done_first == tracker[TRACKER_W-1:0]) begin" "if (done_load) begin"
plant recall_ack_any recall_stray rtl/device/rk_recall_table.v \
    "wire ack_expected = state_reg[s_recall_ack_tag] == SENT;" \
    "wire ack_expected = state_reg[s_recall_ack_tag] != FREE;"
plant handler_no_inval_wait handler_order rtl/device/rk_host_handler_table.v \
    "state_next[entry] = INVAL_WAIT;" "state_next[entry] = claim_reg[entry] ? INVAL_WAIT : MEMORY;"
plant handler_claim_early handler_order rtl/device/rk_host_handler_table.v \
    "state_next[entry] = LINK;" "state_next[entry] = claim_reg[entry] ? ANSWER : LINK;"
plant handler_no_chain handler_order rtl/device/rk_host_handler_table.v \
    "state_next[entry] = chain_wait ? ORDER : INVAL;" "state_next[entry] = INVAL;"
plant handler_wake_lost handler_order rtl/device/rk_host_handler_table.v \
    "if (here) begin" "if (here && 1'b0) begin"
plant handler_access_twice handler_order rtl/device/rk_host_handler_table.v \
    "state_next[entry] = MEMORY_WAIT;" "state_next[entry] = MEMORY;"
plant handler_answer_early handler_order rtl/device/rk_host_handler_table.v \
    "state_next[entry] = claim_reg[entry] ? ANSWER : MEMORY;" "state_next[entry] = ANSWER;"
plant handler_replay_kept handler_order rtl/device/rk_host_handler_table.v \
    "if (replay_valid && (replay_index == entry[INDEX_W-1:0])) begin" \
    "if (replay_valid && (replay_index == entry[INDEX_W-1:0]) && 1'b0) begin"

plant distributor_order_head_always distributor_order rtl/device/rk_distributor_order.v \
    "head_reg[wt_waiter]       <= !attach_list_busy;" "head_reg[wt_waiter]       <= 1'b1;"
plant distributor_order_lane_promotion distributor_order rtl/device/rk_distributor_order.v \
    "(lane_mark && (lane_waiter_reg == write_promotion_waiter));" "1'b0;"
plant distributor_order_lane_walker distributor_order rtl/device/rk_distributor_order.v \
    "!(lane_take && (lane_mshr == walk_mshr));" "1'b1;"
plant distributor_order_lane_stall distributor_order rtl/device/rk_distributor_order.v \
    "(!write_promotion_room || check_holds_write);" "!write_promotion_room;"
plant distributor_order_walker_drops distributor_order rtl/device/rk_distributor_order.v \
    "!(lane_take && (lane_mshr == walk_mshr));" "!lane_take;"
plant distributor_order_split_pushed_twice distributor_order rtl/device/rk_distributor_arrival.v \
    "!(answer_from_data && (beat_mshr == response_mshr_reg));" "1'b1;"
plant distributor_read_bank distributor_read rtl/common/rk_fifo_ram_pair.v \
    "assign second_bank = first_valid ? !push_bank_reg : push_bank_reg;" \
    "assign second_bank = push_bank_reg;"
plant fifo_ram_pair_pop_turn fifo_ram_pair rtl/common/rk_fifo_ram_pair.v \
    "pop_bank_reg  <= pop_bank_reg ^ pop;" "pop_bank_reg  <= pop_bank_reg;"
plant distributor_read_half distributor_read rtl/device/rk_distributor_read.v \
    "(data_half_reg ? high_half : low_half)" "(data_half_reg ? low_half : high_half)"
plant distributor_write_waiter distributor_write rtl/device/rk_distributor_write.v \
    "waiter_reg  <= entry_waiter;" "waiter_reg  <= push_waiter_reg;"
plant distributor_write_okay distributor_write rtl/device/rk_distributor_write.v \
    "bresp_reg   <= entry_resp;" "bresp_reg   <= \`RK_AXI_RESP_OKAY;"

plant mshr_serve_early mshr_table rtl/device/rk_mshr_table.v \
    "(waiters_reg[entry] == {WAITER_COUNT_W{1'b0}})" \
    "(waiters_reg[entry] <= {{(WAITER_COUNT_W - 1) {1'b0}}, 1'b1})"
plant mshr_answer_early mshr_table rtl/device/rk_mshr_table.v \
    "(outstanding_reg[entry] == {OUTSTANDING_W{1'b0}}) &&" "1'b1 &&"
plant mshr_ask_again mshr_table rtl/device/rk_mshr_table.v \
    "(issue_hit ? {MASK_W{1'b0}} : pending_reg[entry]) | added;" "pending_reg[entry] | added;"
plant mshr_no_close mshr_table rtl/device/rk_mshr_table.v \
    "open_reg[entry] && !close_hit &&" "open_reg[entry] &&"
plant mshr_no_hold mshr_table rtl/device/rk_mshr_table.v \
    "!write_reg[entry] && !held_reg[entry] &&" "!write_reg[entry] &&"
plant mshr_error_any_row mshr_table rtl/device/rk_mshr_table.v \
    "error_hit = error_valid && (error_index == entry[INDEX_W-1:0]);" "error_hit = error_valid;"

plant coalescer_join_answered coalescer rtl/device/rk_coalescer_pipeline.v \
    "((c_need_reg & answered_now) == {MASK_W{1'b0}});" "1'b1;"
plant coalescer_join_failed coalescer rtl/device/rk_coalescer_pipeline.v \
    "((err_valid && (err_mshr == c_cam_open_index_reg)) ? err_mask : {MASK_W{1'b0}});" \
    "{MASK_W{1'b0}};"
plant coalescer_requested_kept coalescer rtl/device/rk_mshr_table.v \
    "requested_next[entry] = requested_reg[entry] | added;" \
    "requested_next[entry] = requested_reg[entry];"
plant coalescer_error_served coalescer rtl/device/rk_coalescer_slots.v \
    "assign serve_read_valid  = serve_read_valid_reg && attached_read;" \
    "assign serve_read_valid  = serve_read_valid_reg;"
plant coalescer_error_write_served coalescer rtl/device/rk_coalescer_slots.v \
    "assign serve_write_valid = serve_write_valid_reg && attached_write;" \
    "assign serve_write_valid = serve_write_valid_reg;"
plant coalescer_write_leaves_open coalescer rtl/device/rk_coalescer.v \
    ".close_valid      ((op_write || (op_read && !attach)) && open_ok)," \
    ".close_valid      ((op_read && !attach) && open_ok),"
plant coalescer_forward_no_write coalescer rtl/device/rk_coalescer_pipeline.v \
    "first_write_valid_reg  <= c_write_reg || write_ok;" "first_write_valid_reg  <= write_ok;"
plant coalescer_flush_no_hold coalescer_flush rtl/device/rk_coalescer_intake.v \
    "assign ar_blocked = (|line_hit) || ar_flushed;" "assign ar_blocked = (|line_hit);"
plant coalescer_flush_open_only coalescer_flush rtl/device/rk_mshr_table.v \
    "flush_mark_reg <= {MSHRS{flush_active}} & valid_reg & ~write_reg & page_equal;" \
    "flush_mark_reg <= {MSHRS{flush_active}} & valid_reg & open_reg & page_equal;"
plant coalescer_flush_no_close coalescer_flush rtl/device/rk_mshr_table.v \
    "!flush_mark_reg[entry] && !retiring[entry];" "!retiring[entry];"
plant coalescer_flush_no_settle coalescer_flush rtl/device/rk_coalescer.v \
    "localparam [SETTLE_W-1:0] SETTLE_CYCLES = 5;" "localparam [SETTLE_W-1:0] SETTLE_CYCLES = 1;"
plant coalescer_link_short_drain coalescer_link rtl/device/rk_coalescer.v \
    "localparam [DRAIN_W-1:0] DRAIN_CYCLES = 15;" "localparam [DRAIN_W-1:0] DRAIN_CYCLES = 3;"
plant coalescer_link_no_stale coalescer_link rtl/device/rk_mshr_table.v \
    "down_hit = link_down && busy[entry];" "down_hit = 1'b0;"
plant coalescer_link_walk_wraps coalescer_link rtl/device/rk_coalescer.v \
    "walk_active_reg <= (walk_index_reg != LAST_MSHR);" "walk_active_reg <= 1'b1;"
plant coalescer_return_abort_fresh coalescer_return rtl/device/rk_mshr_table.v \
    "assign walk_abort = stale_reg[walk_index] && busy[walk_index];" \
    "assign walk_abort = busy[walk_index];"
plant coalescer_return_join_stale coalescer_return rtl/device/rk_mshr_table.v \
    "open_next[entry] = open_reg[entry] && !close_hit && !abort_hit && !down_hit &&" \
    "open_next[entry] = open_reg[entry] && !close_hit && !abort_hit &&"
plant drain_low_bound drain_visit rtl/device/rk_filter_walk.v \
    "assign m_walk_low    = set_reg < first_reg[SET_W-1:0]" \
    "assign m_walk_low    = set_reg <= first_reg[SET_W-1:0]"
plant drain_high_bound drain_range rtl/device/rk_filter_walk.v \
    "assign m_walk_high   = set_reg < limit_reg[SET_W-1:0]" \
    "assign m_walk_high   = set_reg <= limit_reg[SET_W-1:0]"
plant drain_no_last_set drain_bound rtl/device/rk_filter_walk.v \
    "wire last_set = left_reg == {{SET_W{1'b0}}, 1'b1};" "wire last_set = 1'b0;"
plant drain_done_held drain_once rtl/device/rk_filter_walk.v \
    "done_reg   <= 1'b0;" "done_reg   <= done_reg;"

plant proxy_read_not_held proxy_order rtl/host/rk_proxy_tags.v \
    "wire [TAGS-1:0] holding = (write_reg & ~answered_reg & ~write_done_now) | (~write_reg & ~sent_reg);" \
    "wire [TAGS-1:0] holding = (write_reg & ~answered_reg & ~write_done_now);"
plant proxy_write_held_until_sent proxy_order rtl/host/rk_proxy_tags.v \
    "wire [TAGS-1:0] holding = (write_reg & ~answered_reg & ~write_done_now) | (~write_reg & ~sent_reg);" \
    "wire [TAGS-1:0] holding = (write_reg & ~sent_reg & ~write_done_now) | (~write_reg & ~sent_reg);"
plant proxy_answer_error_dropped proxy_order rtl/host/rk_proxy.v \
    ".s_data ({rsp_tag, rsp_fab_op, rsp_err})," ".s_data ({rsp_tag, rsp_fab_op, \`RK_ERR_OK}),"
plant proxy_recall_data_ignored proxy_order rtl/host/rk_host_recall.v \
    "if (!owed_load_reg[entry] && dat_wait_reg[entry] == ZERO_COUNT &&" "if ("
plant proxy_send_header_withdrawn proxy_send rtl/host/rk_proxy_send.v \
    "assign m_req_valid  = req_valid_reg && (link_open || req_held_reg);" \
    "assign m_req_valid  = req_valid_reg && link_open;"
plant proxy_send_header_kept_unoffered proxy_send rtl/host/rk_proxy_send.v \
    "req_valid_reg <= req_held_next;" "req_valid_reg <= req_valid_reg;"
plant proxy_send_write_loaded_at_link_down proxy_send rtl/host/rk_proxy_send.v \
    "(link_down && (!out_keep || out_done))" "(link_down && !out_keep)"
plant proxy_send_second_beat_dropped proxy_send rtl/host/rk_proxy_send.v \
    "out_keep = out_held_reg || out_second_reg;" "out_keep = out_held_reg;"

plant client_fill_cache_state client_owner rtl/host/rk_client_pipe.v \
    "state_write_entry = {complete_busy, filled_state, filled_valid, filled_dirty};" \
    "state_write_entry = {complete_busy, entry_state, filled_valid, filled_dirty};"
plant client_handover_held client_owner rtl/host/rk_client_mshr.v \
    "handed_valid = held_valid_reg[retire_index] | written_reg[retire_index];" \
    "handed_valid = held_valid_reg[retire_index];"
plant client_fill_over_valid client_owner rtl/host/rk_client_mshr.v \
    "~held_valid_reg[lane_index_reg[lane]][lane*HALF+:HALF];" "{HALF{1'b1}};"
plant client_table_fill_over_valid client_mshr rtl/host/rk_client_mshr.v \
    "~held_valid_reg[lane_index_reg[lane]][lane*HALF+:HALF];" "{HALF{1'b1}};"
plant client_victim_kept client_snoop rtl/host/rk_client_pipe.v \
    "      if (s2_hit_reg) begin" "      if (s2_hit_reg || victim_dirty) begin" induction
plant client_evict_read_victim_lost client_evict rtl/host/rk_client_pipe.v \
    "wire wb_alloc = fresh_alloc && victim_dirty;" "wire wb_alloc = write_alloc && victim_dirty;"
plant client_evict_victim_stays client_evict rtl/host/rk_client_pipe.v \
    "      if (s2_hit_reg) begin" "      if (s2_hit_reg || victim_dirty) begin"
plant client_evict_snoop_misses_buffer client_evict rtl/host/rk_client_pipe.v \
    "wire snoop_from_buffer = is_snoop && !s2_hit_reg && wb_match_any;" \
    "wire snoop_from_buffer = is_snoop && !s2_hit_reg && wb_match_any && 1'b0;"
plant client_evict_mix_owned_victim_dropped client_evict_mix rtl/host/rk_client_pipe.v \
    "wire                   victim_dirty = !s2_hit_reg && (entry_state != \`RK_MOESI_I) &&" \
    "wire                   victim_dirty = !s2_hit_reg && (entry_state == \`RK_MOESI_M) &&"
plant client_evict_mix_clean_written_back client_evict_mix rtl/host/rk_client_pipe.v \
    "assign wb_alloc_dirty = entry_dirty_valid;" "assign wb_alloc_dirty = entry_valid;"

[ "$failures" -eq 0 ]

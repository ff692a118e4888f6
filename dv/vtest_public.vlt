`verilator_config
// Internal state that target tests sample for their figures
public_flat_rd -module "rk_client_wbuf" -var "valid_reg"
public_flat_rd -module "rk_client_mshr" -var "free_any"
public_flat_rd -module "rk_client_mshr" -var "parked_reg"
// Ports inside the device agent that the recall and drain bound tests watch
public_flat_rd -module "rk_device_agent" -var "m_phy_flit"
public_flat_rd -module "rk_device_agent" -var "m_phy_valid"
public_flat_rd -module "rk_link_port" -var "s_snp_*"
public_flat_rd -module "rk_link_port" -var "s_dat_*"
public_flat_rd -module "rk_link_port" -var "s_rsp_*"
// Snapshots of recalls, which the handler's recall bound test follows
public_flat_rd -module "rk_filter" -var "m_snap_*"
public_flat_rd -module "rk_filter" -var "s_drain_*"
public_flat_rd -module "rk_filter" -var "m_drain_done"
// Tracker claims and releases, which time every recall for the drain bound
public_flat_rd -module "rk_recall_table" -var "claim_*"
public_flat_rd -module "rk_recall_table" -var "release_*"
// The walk's set, which the drain tests of the filter groups follow
public_flat_rd -module "rk_filter_walk" -var "set_reg"
// The drain step's hold, in which the small filter group counts lookups
public_flat_rd -module "rk_filter_pipe" -var "walk_hold_reg"
// Credit counts of the host's packer, which the streaming targets sample
public_flat_rd -module "rk_packer" -var "credit_count"
// The order unit's re-append and attach, which a gpu_port cover point samples
public_flat_rd -module "rk_distributor_order" -var "wt_mshr"
public_flat_rd -module "rk_distributor_order" -var "lookup_mshr"
public_flat_rd -module "rk_distributor_order" -var "check_reappend"
public_flat_rd -module "rk_distributor_order" -var "check_mshr_reg"
public_flat_rd -module "rk_distributor_order" -var "attach_wait_append"
public_flat_rd -module "rk_distributor_order" -var "attach_base_nonempty"
public_flat_rd -module "rk_distributor_order" -var "append_same_mshr"
// The proxy tag table's answer and link_down, which a proxy reset test lines up
public_flat_rd -module "rk_proxy_tags" -var "link_down"
public_flat_rd -module "rk_proxy_tags" -var "answer_dat_valid"
// The link-down walk and the AW queue, which the one-edge reset tests of gpu_port_errors wait for
public_flat_rd -module "rk_coalescer" -var "walk_active_reg"
public_flat_rd -module "rk_coalescer" -var "walk_index_reg"
public_flat_rd -module "rk_coalescer_intake" -var "queue_count_reg"
public_flat_rd -module "rk_coalescer_intake" -var "queue_head_reg"
// The senders' beat state and offers at link_down, which the proxy fault tests watch
public_flat_rd -module "rk_proxy_send" -var "link_down"
public_flat_rd -module "rk_proxy_send" -var "out_valid_reg"
public_flat_rd -module "rk_proxy_send" -var "out_second_reg"
public_flat_rd -module "rk_proxy_send" -var "m_req_*"
public_flat_rd -module "rk_proxy_send" -var "m_wrt_*"

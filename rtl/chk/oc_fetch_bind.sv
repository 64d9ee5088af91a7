// ============================================================================
// oc_fetch_bind.sv : binds checkers to the fetch and cache blocks
// ============================================================================

bind oc_icache oc_icache_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_icache_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .accept_en_q          (accept_en_q),
    .fe_ic_req_valid_f0   (fe_ic_req_valid_f0),
    .fe_ic_req_f0         (fe_ic_req_f0),
    .ic_fe_req_ready_f0   (ic_fe_req_ready_f0),
    .ic_fe_rsp_valid_f1   (ic_fe_rsp_valid_f1),
    .ic_fe_rsp_f1         (ic_fe_rsp_f1),
    .ic_l1_refill_valid_f1(ic_l1_refill_valid_f1),
    .ic_l1_refill_f1      (ic_l1_refill_f1),
    .l1_ic_refill_ready_a (l1_ic_refill_ready_a),
    .lc_ic_inval_req_l    (lc_ic_inval_req_l),
    .ic_lc_inval_done_f1  (ic_lc_inval_done_f1),
    .lk_valid_f1_q        (lk_valid_f1_q),
    .miss_free_f0         (miss_free_f0),
    .room_used_f0         (room_used_f0),
    .hit_ways_f1          (hit_ways_f1),
    .hit_f1               (hit_f1),
    .lk_line_f1_q         (lk_line_f1_q),
    .lk_bank_f1_q         (lk_bank_f1_q),
    .bank_rd_f1           (bank_rd_f1),
    .bank_wr_a2           (bank_wr_a2),
    .line_valid_q         (line_valid_q),
    .line_pend_q          (line_pend_q)
);

bind oc_icache_miss oc_icache_miss_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_icache_miss_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ent_valid_q          (ent_valid_q),
    .ent_line_q           (ent_line_q),
    .ent_sent_q           (ent_sent_q),
    .ent_beat_q           (ent_beat_q),
    .need_entry           (need_entry),
    .free_before          (free_before),
    .alloc_onehot         (alloc_onehot),
    .ic_l1_refill_valid_f1(ic_l1_refill_valid_f1),
    .ic_l1_refill_f1      (ic_l1_refill_f1),
    .l1_ic_beat_valid_a   (l1_ic_beat_valid_a),
    .l1_ic_beat_entry_a   (l1_ic_beat_a.entry),
    .beat_valid_a1_q      (beat_valid_a1_q),
    .beat_entry_a1        (beat_entry_a1),
    .beat_last_a1         (beat_a1_q.last)
);

bind oc_fetch oc_fetch_chk #(
    .WARP_SLOTS(WARP_SLOTS)
) u_fetch_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .lc_sc_warp_init_valid_l(lc_sc_warp_init_valid_l),
    .lc_sc_warp_init_wslot_l(lc_sc_warp_init_l.wslot),
    .lc_sc_warp_init_pc_l   (lc_sc_warp_init_l.pc),
    .fe_ic_req_valid_f0     (fe_ic_req_valid_f0),
    .fe_ic_req_f0           (fe_ic_req_f0),
    .ic_fe_req_ready_f0     (ic_fe_req_ready_f0),
    .ic_fe_rsp_valid_f1     (ic_fe_rsp_valid_f1),
    .ic_fe_rsp_wslot_f1     (ic_fe_rsp_f1.wslot),
    .fe_de_bundle_valid_f1  (fe_de_bundle_valid_f1),
    .fe_de_bundle_f1        (fe_de_bundle_f1),
    .de_fe_ibuf_free_d      (de_fe_ibuf_free_d),
    .is_fe_redirect_valid_i (is_fe_redirect_valid_i),
    .is_fe_redirect_i       (is_fe_redirect_i),
    .sel_load               (sel_load),
    .sel_grant              (sel_grant),
    .warp_state_q           (warp_state_q),
    .warp_flight_q          (warp_flight_q),
    .warp_killed            (warp_killed),
    .slot_valid_f2_q        (slot_valid_f2_q),
    .slot_kind_f2           (slot_f2_q.kind),
    .slot_wslot_f2          (slot_f2_q.wslot),
    .rsp_bundle             (rsp_bundle),
    .rsp_wait_fill          (rsp_wait_fill)
);

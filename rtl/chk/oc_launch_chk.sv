// ============================================================================
// oc_launch_chk.sv : launch and containment handshake and state assertions
// ============================================================================

module oc_launch_chk
  import oc_pkg::*;
  import oc_launch_pkg::*;
#(
    parameter  int unsigned NUM_SUBCORES  = 4,
    parameter  int unsigned WARP_SLOTS    = 16,
    parameter  int unsigned RELEASE_LIMIT = 64,
    localparam int unsigned NUM_WARPS     = NUM_SUBCORES * WARP_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic                                      s_axis_cta_tready,
    input logic                                      m_axis_done_tvalid,
    input logic                                      m_axis_done_tready,
    input logic        [         OC_AXIS_DATA_W-1:0] m_axis_done_tdata,
    input logic                                      s_apb_pready,
    input logic        [           OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input logic                                      lc_all_cta_cfg_valid_l,
    input oc_cta_t                                   lc_all_cta_cfg_slot_l,
    input logic        [           NUM_SUBCORES-1:0] lc_sc_warp_init_valid_l,
    input logic        [           NUM_SUBCORES-1:0] lc_sc_warp_free_valid_l,
    input logic        [           NUM_SUBCORES-1:0] lc_sc_rf_zero_valid_l,
    input oc_rf_zero_t [           NUM_SUBCORES-1:0] lc_sc_rf_zero_l,
    input logic        [           NUM_SUBCORES-1:0] sc_lc_rf_zero_ready_w,
    input logic        [NUM_SUBCORES*WARP_SLOTS-1:0] lc_sc_bar_release_l,
    input logic                                      lc_l1_zero_valid_l,
    input logic        [          OC_SMEM_ROW_W-1:0] lc_l1_zero_row_l,
    input logic                                      l1_lc_zero_ready_m,
    input logic        [                        1:0] lc_l1_split_l,
    input logic                                      lc_l1_inval_req_l,
    input logic                                      lc_ic_inval_req_l,

    // internal state
    input oc_cta_state_e [OC_CTA_SLOTS-1:0] al_all_state_l,
    input logic          [   NUM_WARPS-1:0] wp_all_owned_l,
    input logic          [             4:0] al_ap_resident_l
);

  // ---- nothing transfers in reset ----
  // A reset that is already low at time zero has no falling edge, so the
  // simulator clears the asynchronous-reset flops only at the first clock
  // edge, which the rule skips.
  bit reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) reset_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !s_axis_cta_tready && !s_apb_pready
      && !m_axis_done_tvalid && (lc_sc_warp_init_valid_l == '0) && (lc_sc_rf_zero_valid_l == '0)
      && !lc_l1_zero_valid_l && !lc_all_cta_cfg_valid_l);

  // ---- ports still closed in the first cycle after reset ----
  logic out_of_reset_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  a_closed_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_of_reset_q |-> !s_axis_cta_tready && !s_apb_pready);

  // ---- valid holds its payload until accepted ----
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_done_tvalid && !m_axis_done_tready |=> m_axis_done_tvalid
      && $stable(
      m_axis_done_tdata
  ));

  a_l1_zero_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_l1_zero_valid_l && !l1_lc_zero_ready_m |=> lc_l1_zero_valid_l
      && $stable(
      lc_l1_zero_row_l
  ));

  for (genvar s = 0; s < NUM_SUBCORES; s++) begin : g_sc
    a_rf_zero_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        lc_sc_rf_zero_valid_l[s] && !sc_lc_rf_zero_ready_w[s] |=> lc_sc_rf_zero_valid_l[s]
        && $stable(
        lc_sc_rf_zero_l[s]
    ));
  end

  // ---- kill, release and configuration only for live CTAs and warps ----
  for (genvar c = 0; c < OC_CTA_SLOTS; c++) begin : g_cta
    a_kill_resident :
    assert property (@(posedge clk) disable iff (!rst_n)
        lc_all_kill_l[c] |-> al_all_state_l[c] != OC_CTA_FREE);
  end

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lc_sc_bar_release_l & ~wp_all_owned_l) == '0);

  a_config_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_all_cta_cfg_valid_l |-> al_all_state_l[lc_all_cta_cfg_slot_l] == OC_CTA_SETUP);

  a_no_free_during_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_all_cta_cfg_valid_l |-> (lc_sc_warp_init_valid_l == '0));

  // ---- split changes only with the SM empty, the L1 invalidated after ----
  a_split_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (lc_l1_split_l != $past(
      lc_l1_split_l
  )) |-> ($past(
      al_ap_resident_l
  ) == '0));

  a_split_inval :
  assert property (@(posedge clk) disable iff (!rst_n) (lc_l1_split_l != $past(
      lc_l1_split_l
  )) |-> lc_l1_inval_req_l);

  a_split_legal :
  assert property (@(posedge clk) disable iff (!rst_n) lc_l1_split_l != 2'd0);

  // ---- warps are freed only for a finishing CTA ----
  logic freeing;
  always_comb begin
    freeing = 1'b0;
    for (int c = 0; c < OC_CTA_SLOTS; c++) begin
      if (al_all_state_l[c] == OC_CTA_FREEING) freeing = 1'b1;
    end
  end

  a_free_finishing :
  assert property (@(posedge clk) disable iff (!rst_n) (lc_sc_warp_free_valid_l != '0) |-> freeing);

  // ---- release of a CTA killed in admission ----
  // A CTA killed before its descriptor is taken has made no AXI access, so
  // its release is timed from the kill. The count stops when its slot leaves
  // FREEING, one or two cycles after its last warp slot is freed.
  logic [OC_CTA_SLOTS-1:0] kill_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_q <= '0;
    else kill_q <= lc_all_kill_l;
  end

  for (genvar c = 0; c < OC_CTA_SLOTS; c++) begin : g_admit_kill
    logic        waiting_q;
    int unsigned age_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
        age_q     <= 0;
      end else if (lc_all_kill_l[c] && !kill_q[c] && (al_all_state_l[c] == OC_CTA_SETUP)) begin
        waiting_q <= 1'b1;
        age_q     <= 0;
      end else if (waiting_q) begin
        if ((al_all_state_l[c] == OC_CTA_PUSH) || (al_all_state_l[c] == OC_CTA_FREE)) begin
          waiting_q <= 1'b0;
        end
        age_q <= age_q + 1;
      end
    end

    a_admit_kill_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting_q && (al_all_state_l[c] != OC_CTA_PUSH) && (al_all_state_l[c] != OC_CTA_FREE)
        |-> age_q < RELEASE_LIMIT)
    else
      $error("CTA slot %0d killed in admission not released %0d cycles after its kill", c, age_q);

    c_admit_kill :
    cover property (@(posedge clk) disable iff (!rst_n)
        lc_all_kill_l[c] && !kill_q[c] && (al_all_state_l[c] == OC_CTA_SETUP));
  end

  a_ic_inval_with_l1 :
  assert property (@(posedge clk) disable iff (!rst_n) lc_ic_inval_req_l && !$past(
      lc_ic_inval_req_l
  ) |-> lc_l1_inval_req_l);

  // ---- cover points: completions by cause ----
  oc_done_t  done_beat;
  logic      done_sent;
  oc_cause_e fault_cause;
  oc_cause_e reject_cause;

  assign done_beat = oc_done_t'(m_axis_done_tdata);
  assign done_sent = m_axis_done_tvalid && m_axis_done_tready;
  assign fault_cause  = (done_sent && (done_beat.status == OC_DONE_FAULT)) ? done_beat.cause
                                                                           : OC_CAUSE_NONE;
  assign reject_cause = (done_sent && (done_beat.status == OC_DONE_REJECTED)) ? done_beat.cause
                                                                              : OC_CAUSE_NONE;

  c_fault_illegal :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_ILLEGAL);
  c_fault_reg_range :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_REG_RANGE);
  c_fault_pc_range :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_PC_RANGE);
  c_fault_addr_range :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_ADDR_RANGE);
  c_fault_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_MISALIGNED);
  c_fault_permission :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_PERMISSION);
  c_fault_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_SLVERR);
  c_fault_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_DECERR);
  c_fault_bar_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_BAR_MISMATCH);
  c_fault_bar_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_BAR_TIMEOUT);
  c_fault_stack_ovf :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_STACK_OVF);
  c_fault_killed :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_KILLED);
  c_fault_atomic :
  cover property (@(posedge clk) disable iff (!rst_n) fault_cause == OC_CAUSE_ATOMIC);

  c_rej_length :
  cover property (@(posedge clk) disable iff (!rst_n) reject_cause == OC_CAUSE_REJ_LENGTH);
  c_rej_field :
  cover property (@(posedge clk) disable iff (!rst_n) reject_cause == OC_CAUSE_REJ_FIELD);
  c_rej_capacity :
  cover property (@(posedge clk) disable iff (!rst_n) reject_cause == OC_CAUSE_REJ_CAPACITY);

  // ---- cover points: zeroing, invalidation and splits ----
  c_rf_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      (lc_sc_rf_zero_valid_l & sc_lc_rf_zero_ready_w) != '0);
  c_smem_zero :
  cover property (@(posedge clk) disable iff (!rst_n) lc_l1_zero_valid_l && l1_lc_zero_ready_m);
  c_l1_inval :
  cover property (@(posedge clk) disable iff (!rst_n) lc_l1_inval_req_l);
  c_ic_inval :
  cover property (@(posedge clk) disable iff (!rst_n) lc_ic_inval_req_l);
  c_split_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      lc_all_cta_cfg_valid_l && (lc_l1_split_l == 2'd1));
  c_split_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      lc_all_cta_cfg_valid_l && (lc_l1_split_l == 2'd2));
  c_split_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      lc_all_cta_cfg_valid_l && (lc_l1_split_l == 2'd3));
  c_split_change :
  cover property (@(posedge clk) disable iff (!rst_n) lc_l1_split_l != $past(lc_l1_split_l));

endmodule

// ============================================================================
// oc_fetch.sv : per-warp fetch PC, warp selection and miss replay
// ============================================================================

module oc_fetch
  import oc_pkg::*;
  import oc_fetch_pkg::*;
#(
    parameter int unsigned WARP_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic lc_all_cta_cfg_valid_l,
    input oc_cta_t lc_all_cta_cfg_slot_l,
    input oc_cta_cfg_t lc_all_cta_cfg_l,
    input logic [OC_CTA_SLOTS-1:0] lc_all_kill_l,
    input logic lc_sc_warp_init_valid_l,
    input oc_warp_init_t lc_sc_warp_init_l,
    input logic lc_sc_warp_free_valid_l,
    input oc_wslot_t lc_sc_warp_free_wslot_l,
    output logic fe_ic_req_valid_f0,
    output oc_ic_req_t fe_ic_req_f0,
    input logic ic_fe_req_ready_f0,
    input logic ic_fe_rsp_valid_f1,
    input oc_ic_rsp_t ic_fe_rsp_f1,
    input logic ic_fe_fill_valid_f1,
    input oc_ic_fill_t ic_fe_fill_f1,
    output logic fe_de_bundle_valid_f1,
    output oc_fetch_bundle_t fe_de_bundle_f1,
    input logic [WARP_SLOTS-1:0][1:0] de_fe_ibuf_free_d,
    input logic is_fe_redirect_valid_i,
    input oc_redirect_t is_fe_redirect_i,
    input logic [WARP_SLOTS-1:0] ss_fe_rpc_valid_i,
    input oc_pc_t [WARP_SLOTS-1:0] ss_fe_rpc_i
);

  localparam int unsigned IDX_W = $clog2(WARP_SLOTS);
  localparam int unsigned INSTR_IDX_W = 2;  // instruction inside a 32-byte sector
  localparam int unsigned INSTR_OFS = 3;  // byte address bit of the instruction index
  localparam int unsigned SECTOR_INSTRS = OC_SECTOR_W / OC_INSTR_W;
  localparam int unsigned CODE_OFS_W = OC_PC_W + INSTR_OFS + 1;
  localparam int unsigned HOLD_W = 2;

  // A warp waits this many cycles after its bundle before it can be selected
  // again, so that decode's free count includes the bundle.
  localparam logic [HOLD_W-1:0] HOLD_CYCLES = 2'd2;

  // ==========================================================================
  // CTA code windows
  // ==========================================================================

  oc_addr_t [OC_CTA_SLOTS-1:0]                      code_base_q;
  logic     [OC_CTA_SLOTS-1:0][OC_CODE_BYTES_W-1:0] code_bytes_q;

  for (genvar c = 0; c < OC_CTA_SLOTS; c++) begin : g_cta
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        code_base_q[c]  <= '0;
        code_bytes_q[c] <= '0;
      end else if (lc_all_cta_cfg_valid_l && (lc_all_cta_cfg_slot_l == OC_CTA_W'(c))) begin
        code_base_q[c]  <= lc_all_cta_cfg_l.desc.code_base;
        code_bytes_q[c] <= lc_all_cta_cfg_l.desc.code_bytes;
      end
    end
  end

  // ==========================================================================
  // Warp state
  // ==========================================================================

  logic              [WARP_SLOTS-1:0]             warp_valid_q;
  oc_fe_warp_state_e [WARP_SLOTS-1:0]             warp_state_q;
  oc_pc_t            [WARP_SLOTS-1:0]             warp_pc_q;
  oc_cta_t           [WARP_SLOTS-1:0]             warp_cta_q;
  oc_line_addr_t     [WARP_SLOTS-1:0]             warp_line_q;
  logic              [WARP_SLOTS-1:0]             warp_decerr_q;
  logic              [WARP_SLOTS-1:0]             warp_flight_q;
  logic              [WARP_SLOTS-1:0]             warp_drop_q;
  logic              [WARP_SLOTS-1:0][HOLD_W-1:0] warp_hold_q;
  logic              [WARP_SLOTS-1:0]             warp_killed;

  always_comb begin
    for (int w = 0; w < WARP_SLOTS; w++) warp_killed[w] = lc_all_kill_l[warp_cta_q[w]];
  end

  // ==========================================================================
  // Warp selection
  // ==========================================================================

  logic        [WARP_SLOTS-1:0] sel_eligible;
  logic        [WARP_SLOTS-1:0] sel_grant;
  logic                         sel_load;
  logic        [     IDX_W-1:0] sel_idx;
  oc_fe_slot_t                  sel_slot;
  logic                         req_valid_q;
  oc_fe_slot_t                  req_q;
  logic                         req_advance;

  always_comb begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      sel_eligible[w] = warp_valid_q[w] && !warp_flight_q[w] && (warp_hold_q[w] == '0) &&
          ((warp_state_q[w] == OC_FE_RUN) || (warp_state_q[w] == OC_FE_FILL_ERR)) &&
          (de_fe_ibuf_free_d[w] != '0) && !warp_killed[w];
    end
  end

  oc_rr_arb #(
      .N(WARP_SLOTS)
  ) u_sel_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (sel_eligible),
      .advance(sel_load),
      .grant  (sel_grant)
  );

  assign req_advance = req_valid_q && ((req_q.kind != OC_FE_KIND_ICACHE) || ic_fe_req_ready_f0);
  assign sel_load    = (!req_valid_q || req_advance) && (sel_eligible != '0);

  // ---- fetch address and code window ----
  oc_pc_t                    sel_pc;
  oc_cta_t                   sel_cta;
  oc_addr_t                  sel_addr;
  logic     [CODE_OFS_W-1:0] sel_ofs;
  logic     [CODE_OFS_W-1:0] sel_next_ofs;

  always_comb begin
    sel_idx  = '0;
    sel_slot = '0;
    for (int w = 0; w < WARP_SLOTS; w++) begin
      if (sel_grant[w]) begin
        sel_idx        = IDX_W'(w);
        sel_slot.wslot = OC_WSLOT_W'(w);
      end
    end
    sel_pc                  = warp_pc_q[sel_idx];
    sel_cta                 = warp_cta_q[sel_idx];
    sel_ofs                 = CODE_OFS_W'(sel_pc) << INSTR_OFS;
    sel_next_ofs            = sel_ofs + (CODE_OFS_W'(1) << INSTR_OFS);
    sel_addr                = code_base_q[sel_cta] + OC_ADDR_W'(sel_ofs);

    sel_slot.pc             = sel_pc;
    sel_slot.line           = sel_addr[OC_ADDR_W-1:OC_LINE_OFS_W];
    sel_slot.offset         = sel_addr[OC_LINE_OFS_W-1:0];
    sel_slot.next_in_window = (sel_next_ofs < code_bytes_q[sel_cta]);
    sel_slot.decerr         = warp_decerr_q[sel_idx];
    if (warp_state_q[sel_idx] == OC_FE_FILL_ERR) sel_slot.kind = OC_FE_KIND_FILL_ERR;
    else if (sel_ofs >= code_bytes_q[sel_cta]) sel_slot.kind = OC_FE_KIND_PC_RANGE;
    else sel_slot.kind = OC_FE_KIND_ICACHE;
  end

  // ---- request register ----
  // A request holds its payload until the cache takes it. Slots that need no
  // cache access pass through in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_valid_q <= 1'b0;
    else if (sel_load || req_advance) req_valid_q <= sel_load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_q <= '0;
    else if (sel_load) req_q <= sel_slot;
  end

  assign fe_ic_req_valid_f0 = req_valid_q && (req_q.kind == OC_FE_KIND_ICACHE);
  assign fe_ic_req_f0.addr  = {req_q.line, req_q.offset[OC_LINE_OFS_W-1:INSTR_OFS], INSTR_OFS'(0)};
  assign fe_ic_req_f0.wslot = req_q.wslot;

  // ==========================================================================
  // Slot pipeline, aligned with the two-cycle cache latency
  // ==========================================================================

  logic        slot_valid_f1_q;
  oc_fe_slot_t slot_f1_q;
  logic        slot_valid_f2_q;
  oc_fe_slot_t slot_f2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_f1_q <= 1'b0;
      slot_valid_f2_q <= 1'b0;
    end else begin
      slot_valid_f1_q <= req_advance;
      slot_valid_f2_q <= slot_valid_f1_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_f1_q <= '0;
      slot_f2_q <= '0;
    end else begin
      if (req_advance) slot_f1_q <= req_q;
      if (slot_valid_f1_q) slot_f2_q <= slot_f1_q;
    end
  end

  // ==========================================================================
  // Response: instruction extraction
  // ==========================================================================

  logic             [        IDX_W-1:0] rsp_idx;
  logic                                 rsp_drop;
  logic             [  INSTR_IDX_W-1:0] rsp_instr_idx;
  oc_raw_instr_t    [SECTOR_INSTRS-1:0] rsp_sector;
  oc_raw_instr_t                        rsp_first;
  oc_raw_instr_t                        rsp_second;
  logic                                 rsp_stop_first;
  logic                                 rsp_stop_second;
  logic                                 rsp_take_second;
  logic                                 rsp_bundle;
  logic                                 rsp_wait_fill;
  logic                                 rsp_stop;
  oc_pc_t                               rsp_next_pc;
  logic                                 bundle_valid_q;
  oc_fetch_bundle_t                     bundle_q;
  oc_fetch_bundle_t                     bundle_d;
  oc_cta_t                              bundle_cta_q;

  assign rsp_idx = slot_f2_q.wslot[IDX_W-1:0];
  assign rsp_instr_idx = slot_f2_q.offset[INSTR_OFS+:INSTR_IDX_W];
  assign rsp_sector = ic_fe_rsp_f1.sector;

  // A slot freed or started again in the response cycle drops the response.
  assign rsp_drop = warp_drop_q[rsp_idx] || warp_killed[rsp_idx] ||
      (lc_sc_warp_free_valid_l && (lc_sc_warp_free_wslot_l == slot_f2_q.wslot)) ||
      (lc_sc_warp_init_valid_l && (lc_sc_warp_init_l.wslot == slot_f2_q.wslot));

  // Fetch reads a few fields of the launch broadcasts; the response's warp
  // slot is compared with the slot pipeline by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{lc_all_cta_cfg_l, lc_sc_warp_init_l, ic_fe_rsp_f1.wslot};
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rsp_first = rsp_sector[rsp_instr_idx];
    rsp_second = rsp_sector[rsp_instr_idx+1'b1];
    rsp_stop_first = oc_is_ctrl(oc_opcode_e'(rsp_first[OC_INSTR_W-1-:8])) ||
        (ss_fe_rpc_valid_i[rsp_idx] && (slot_f2_q.pc + 1'b1 == ss_fe_rpc_i[rsp_idx]));
    rsp_stop_second = oc_is_ctrl(oc_opcode_e'(rsp_second[OC_INSTR_W-1-:8])) ||
        (ss_fe_rpc_valid_i[rsp_idx] && (slot_f2_q.pc + OC_PC_W'(2) == ss_fe_rpc_i[rsp_idx]));
    rsp_take_second = !rsp_stop_first && (rsp_instr_idx != '1) && slot_f2_q.next_in_window &&
        (de_fe_ibuf_free_d[rsp_idx] == 2'd2);

    rsp_bundle = 1'b0;
    rsp_wait_fill = 1'b0;
    rsp_stop = 1'b1;
    rsp_next_pc = slot_f2_q.pc;
    bundle_d = '0;
    bundle_d.wslot = slot_f2_q.wslot;
    bundle_d.pc = slot_f2_q.pc;
    bundle_d.count = 2'd1;
    bundle_d.cause = OC_CAUSE_NONE;

    case (slot_f2_q.kind)
      OC_FE_KIND_ICACHE: begin
        if (ic_fe_rsp_valid_f1 && ic_fe_rsp_f1.hit) begin
          rsp_bundle        = 1'b1;
          bundle_d.instr[0] = rsp_first;
          if (rsp_take_second) begin
            bundle_d.count    = 2'd2;
            bundle_d.instr[1] = rsp_second;
            rsp_stop          = rsp_stop_second;
            rsp_next_pc       = slot_f2_q.pc + OC_PC_W'(2);
          end else begin
            rsp_stop    = rsp_stop_first;
            rsp_next_pc = slot_f2_q.pc + 1'b1;
          end
        end else begin
          rsp_wait_fill = 1'b1;
        end
      end
      OC_FE_KIND_PC_RANGE: begin
        rsp_bundle     = 1'b1;
        bundle_d.cause = OC_CAUSE_PC_RANGE;
      end
      OC_FE_KIND_FILL_ERR: begin
        rsp_bundle     = 1'b1;
        bundle_d.cause = slot_f2_q.decerr ? OC_CAUSE_DECERR : OC_CAUSE_SLVERR;
      end
      default: ;
    endcase

    rsp_bundle    = rsp_bundle && slot_valid_f2_q && !rsp_drop;
    rsp_wait_fill = rsp_wait_fill && slot_valid_f2_q && !rsp_drop;
  end

  // ---- bundle register ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bundle_valid_q <= 1'b0;
    else bundle_valid_q <= rsp_bundle;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bundle_q     <= '0;
      bundle_cta_q <= '0;
    end else if (rsp_bundle) begin
      bundle_q     <= bundle_d;
      bundle_cta_q <= warp_cta_q[rsp_idx];
    end
  end

  assign fe_de_bundle_valid_f1 = bundle_valid_q && !lc_all_kill_l[bundle_cta_q];
  assign fe_de_bundle_f1       = bundle_q;

  // ==========================================================================
  // Warp state updates
  // ==========================================================================

  for (genvar w = 0; w < WARP_SLOTS; w++) begin : g_warp
    logic init_hit;
    logic free_hit;
    logic sel_hit;
    logic rsp_hit;
    logic redir_hit;
    logic fill_hit;

    assign init_hit = lc_sc_warp_init_valid_l && (lc_sc_warp_init_l.wslot == OC_WSLOT_W'(w));
    assign free_hit = lc_sc_warp_free_valid_l && (lc_sc_warp_free_wslot_l == OC_WSLOT_W'(w));
    assign sel_hit = sel_load && sel_grant[w];
    assign rsp_hit = slot_valid_f2_q && (rsp_idx == IDX_W'(w));
    assign redir_hit = is_fe_redirect_valid_i && (is_fe_redirect_i.wslot == OC_WSLOT_W'(w)) &&
        (warp_state_q[w] == OC_FE_WAIT_REDIR) && !warp_flight_q[w];
    assign fill_hit  = ic_fe_fill_valid_f1 && (warp_state_q[w] == OC_FE_WAIT_FILL) &&
        (warp_line_q[w] == ic_fe_fill_f1.line);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) warp_valid_q[w] <= 1'b0;
      else if (init_hit || free_hit) warp_valid_q[w] <= init_hit;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) warp_cta_q[w] <= '0;
      else if (init_hit) warp_cta_q[w] <= lc_sc_warp_init_l.cta;
    end

    // ---- fetch in flight, and responses of a freed slot ----
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) warp_flight_q[w] <= 1'b0;
      else if (sel_hit || rsp_hit) warp_flight_q[w] <= sel_hit;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) warp_drop_q[w] <= 1'b0;
      else if (init_hit || free_hit || rsp_hit) warp_drop_q[w] <= warp_flight_q[w] && !rsp_hit;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) warp_hold_q[w] <= '0;
      else if ((rsp_hit && rsp_bundle) || (warp_hold_q[w] != '0)) begin
        warp_hold_q[w] <= (rsp_hit && rsp_bundle) ? HOLD_CYCLES : warp_hold_q[w] - 1'b1;
      end
    end

    // ---- PC and wait state ----
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        warp_state_q[w] <= OC_FE_RUN;
        warp_pc_q[w]    <= '0;
      end else if (init_hit) begin
        warp_state_q[w] <= OC_FE_RUN;
        warp_pc_q[w]    <= lc_sc_warp_init_l.pc;
      end else if (rsp_hit && rsp_bundle) begin
        warp_state_q[w] <= rsp_stop ? OC_FE_WAIT_REDIR : OC_FE_RUN;
        warp_pc_q[w]    <= rsp_next_pc;
      end else if (rsp_hit && rsp_wait_fill) begin
        warp_state_q[w] <= OC_FE_WAIT_FILL;
      end else if (redir_hit) begin
        warp_state_q[w] <= OC_FE_RUN;
        warp_pc_q[w]    <= is_fe_redirect_i.pc;
      end else if (fill_hit) begin
        warp_state_q[w] <= ic_fe_fill_f1.err ? OC_FE_FILL_ERR : OC_FE_RUN;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        warp_line_q[w]   <= '0;
        warp_decerr_q[w] <= 1'b0;
      end else begin
        if (rsp_hit && rsp_wait_fill) warp_line_q[w] <= slot_f2_q.line;
        if (fill_hit) warp_decerr_q[w] <= ic_fe_fill_f1.decerr;
      end
    end
  end

endmodule

// ============================================================================
// oc_dispatch_ctrl.sv : dispatch picks, chunk counts and requests
// ============================================================================

module oc_dispatch_ctrl
  import oc_pkg::*;
  import oc_collect_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [OC_CTA_SLOTS-1:0] lc_all_kill_l,

    // allocation order
    input logic                 alloc_valid_i,
    input logic [CU_UNIT_W-1:0] alloc_unit_i,

    // collector units
    input  logic          [    CU_UNITS-1:0] cu_busy_q,
    input  logic          [    CU_UNITS-1:0] cu_ready_c,
    input  oc_issue_t     [    CU_UNITS-1:0] cu_issue_q,
    input  oc_warp_data_t                    sfu_operand_q,
    input  logic          [CU_ALU_UNITS-1:0] alu_ready_d,
    input  logic          [CU_ALU_UNITS-1:0] alu_landing_q,
    output logic          [    CU_UNITS-1:0] cu_finish_c,
    output logic          [CU_ALU_UNITS-1:0] alu_first_next_c,

    // operand slices
    output logic          [       CU_ALU_W-1:0] alu_sel_c,
    output logic                                alu_half_c,
    output logic                                lsu_sel_c,
    output logic          [                2:0] var_chunk_q,
    output logic                                var_pair_c,
    input  oc_half_data_t [CU_NARROW_SLOTS-1:0] alu_word_c,
    input  oc_warp_data_t [CU_NARROW_SLOTS-1:0] lsu_word_c,
    input  oc_var_words_t [CU_NARROW_SLOTS-1:0] var_word_c,

    // execution units
    output logic        co_alu_req_valid_c,
    output oc_alu_req_t co_alu_req_c,
    output logic        co_sfu_req_valid_c,
    output oc_sfu_req_t co_sfu_req_c,
    input  logic        sfu_co_req_ready_c,
    output logic        co_var_req_valid_c,
    output oc_var_req_t co_var_req_c,
    input  logic        var_co_req_ready_c,
    output logic        co_lsu_req_valid_c,
    output oc_lsu_req_t co_lsu_req_c,
    output logic        co_lsu_req_killed_c,
    input  logic        lsu_co_req_ready_c
);

  logic [CU_UNITS-1:0] alloc_hit;

  for (genvar unit = 0; unit < CU_UNITS; unit++) begin : g_alloc_hit
    assign alloc_hit[unit] = alloc_valid_i && (alloc_unit_i == CU_UNIT_W'(unit));
  end

  // ==========================================================================
  // FP32/INT32 lanes: oldest ready unit, two half warps back to back
  // ==========================================================================

  logic        [CU_ALU_UNITS-1:0][CU_ALU_UNITS-1:0] alu_older_q;  // [i][j]: i allocated before j
  logic        [CU_ALU_UNITS-1:0][CU_ALU_UNITS-1:0] alu_older_d;
  logic        [CU_ALU_UNITS-1:0]                   alu_ready_c;
  logic        [CU_ALU_UNITS-1:0]                   alu_ready_q;
  logic        [CU_ALU_UNITS-1:0]                   alu_oldest_d;
  logic        [    CU_ALU_W-1:0]                   alu_pick_d;
  logic        [    CU_ALU_W-1:0]                   alu_sel_q;
  logic                                             alu_second_q;
  logic                                             alu_first_c;
  oc_issue_t                                        alu_issue_c;
  oc_alu_sel_t [CU_ALU_UNITS-1:0]                   alu_decode_c;

  assign alu_ready_c = cu_ready_c[CU_ALU_BASE+:CU_ALU_UNITS];

  // ---- oldest unit of a set, lowest index on a tie ----
  function automatic logic [CU_ALU_UNITS-1:0] alu_oldest(
      input logic [CU_ALU_UNITS-1:0] set, input logic [CU_ALU_UNITS-1:0][CU_ALU_UNITS-1:0] older);
    logic [CU_ALU_UNITS-1:0] top;
    for (int unit = 0; unit < CU_ALU_UNITS; unit++) begin
      logic beaten;
      beaten = 1'b0;
      for (int other = 0; other < CU_ALU_UNITS; other++) begin
        beaten |= set[other] && older[other][unit] && (other != unit);
      end
      top[unit] = set[unit] && !beaten;
    end
    return top & ~(top - CU_ALU_UNITS'(1));
  endfunction

  // ---- pick of the next cycle ----
  // The oldest unit is chosen a cycle ahead from the next cycle's ready set
  // and ages, so the request to the lanes starts at the select flops. The
  // unit and the cycle it leaves are unchanged.
  assign alu_oldest_d = alu_oldest(alu_ready_d, alu_older_d);

  always_comb begin
    alu_pick_d = '0;
    for (int unit = 0; unit < CU_ALU_UNITS; unit++) begin
      if (alu_oldest_d[unit]) alu_pick_d = CU_ALU_W'(unit);
    end
  end

  assign alu_first_c        = !alu_second_q && (alu_ready_q != '0);
  assign alu_sel_c          = alu_sel_q;
  assign alu_half_c         = alu_second_q;
  assign co_alu_req_valid_c = alu_second_q || (alu_ready_q != '0);

  assign alu_issue_c        = cu_issue_q[CU_ALU_BASE+32'(alu_sel_c)];

  // The lane selects are decoded from each unit's own instruction register, beside the pick,
  // so the ALU's first stage starts from select bits instead of an opcode decode.
  for (genvar unit = 0; unit < CU_ALU_UNITS; unit++) begin : g_alu_decode
    assign alu_decode_c[unit] = oc_alu_decode(cu_issue_q[CU_ALU_BASE+unit].instr.opcode);
  end

  always_comb begin
    co_alu_req_c          = '0;
    co_alu_req_c.opcode   = alu_issue_c.instr.opcode;
    co_alu_req_c.modifier = alu_issue_c.instr.modifier;
    co_alu_req_c.imm      = alu_issue_c.instr.imm;
    co_alu_req_c.half     = alu_half_c;
    co_alu_req_c.last     = alu_half_c;
    co_alu_req_c.mask     = alu_issue_c.exec_mask[alu_half_c*OC_HALF_LANES+:OC_HALF_LANES];
    co_alu_req_c.psel     = alu_issue_c.psel_mask[alu_half_c*OC_HALF_LANES+:OC_HALF_LANES];
    co_alu_req_c.sel      = {OC_HALF_LANES{alu_decode_c[alu_sel_c]}};
    co_alu_req_c.a        = alu_word_c[SLOT_A];
    co_alu_req_c.b        = alu_word_c[SLOT_B];
    co_alu_req_c.c        = alu_word_c[SLOT_C];
    co_alu_req_c.tag      = oc_cu_tag(alu_issue_c);
  end

  // The select holds through the second half and takes the next pick otherwise
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_second_q <= 1'b0;
      alu_ready_q  <= '0;
      alu_sel_q    <= '0;
    end else begin
      alu_second_q <= alu_first_c;
      alu_ready_q  <= alu_ready_d;
      if (!alu_first_c) alu_sel_q <= alu_pick_d;
    end
  end

  // ---- first half of the next cycle ----
  // When no first half leaves now, the lanes take the oldest unit that is
  // ready now or whose last operand lands now. A unit allocated now without
  // reads is younger than every one of them, so the choice is already final.
  logic [CU_ALU_UNITS-1:0] alu_next_c;

  always_comb begin
    alu_next_c = alu_ready_c | alu_landing_q;
    if (alu_second_q) alu_next_c[alu_sel_q] = 1'b0;
    alu_first_next_c = alu_first_c ? '0 : alu_oldest(alu_next_c, alu_older_q);
  end

  // ---- allocation age ----
  for (genvar unit = 0; unit < CU_ALU_UNITS; unit++) begin : g_alu_age
    for (genvar other = 0; other < CU_ALU_UNITS; other++) begin : g_other
      if (unit != other) begin : g_pair
        always_comb begin
          alu_older_d[unit][other] = alu_older_q[unit][other];
          if (alloc_hit[CU_ALU_BASE+other]) alu_older_d[unit][other] = 1'b1;
          else if (alloc_hit[CU_ALU_BASE+unit]) alu_older_d[unit][other] = 1'b0;
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) alu_older_q[unit][other] <= 1'b0;
          else if (alloc_hit[CU_ALU_BASE+other] || alloc_hit[CU_ALU_BASE+unit])
            alu_older_q[unit][other] <= alu_older_d[unit][other];
        end
      end else begin : g_self
        assign alu_older_q[unit][other] = 1'b0;
        assign alu_older_d[unit][other] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // SFU: eight chunks of four lanes
  // ==========================================================================

  logic          [2:0] sfu_chunk_q;
  logic                sfu_last_c;
  logic                sfu_fire_c;
  oc_issue_t           sfu_issue_c;
  oc_warp_data_t       sfu_a_c;

  assign sfu_issue_c        = cu_issue_q[CU_SFU_UNIT];
  assign sfu_a_c            = sfu_operand_q;
  assign sfu_last_c         = (sfu_chunk_q == 3'(CU_SFU_CHUNKS - 1));
  assign co_sfu_req_valid_c = cu_ready_c[CU_SFU_UNIT];
  assign sfu_fire_c         = co_sfu_req_valid_c && sfu_co_req_ready_c;

  always_comb begin
    co_sfu_req_c       = '0;
    co_sfu_req_c.fn    = oc_sfu_fn_e'(sfu_issue_c.instr.modifier[2:0]);
    co_sfu_req_c.chunk = sfu_chunk_q;
    co_sfu_req_c.last  = sfu_last_c;
    co_sfu_req_c.mask  = sfu_issue_c.exec_mask[sfu_chunk_q*OC_SFU_LANES+:OC_SFU_LANES];
    co_sfu_req_c.a     = sfu_a_c[sfu_chunk_q*OC_SFU_LANES+:OC_SFU_LANES];
    co_sfu_req_c.tag   = oc_cu_tag(sfu_issue_c);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sfu_chunk_q <= '0;
    else if (sfu_fire_c) sfu_chunk_q <= sfu_last_c ? '0 : sfu_chunk_q + 1'b1;
  end

  // ==========================================================================
  // Variant unit: FP64 slot pairs or INT8 sixteen-lane chunks
  // ==========================================================================

  logic      var_last_c;
  logic      var_fire_c;
  oc_issue_t var_issue_c;

  assign var_issue_c = cu_issue_q[CU_VAR_UNIT];
  assign var_pair_c = var_issue_c.instr.pair;
  assign var_last_c         = var_pair_c ? (var_chunk_q == 3'(CU_FP64_CHUNKS - 1))
                                         : (var_chunk_q == 3'(CU_INT8_CHUNKS - 1));
  assign co_var_req_valid_c = cu_ready_c[CU_VAR_UNIT];
  assign var_fire_c = co_var_req_valid_c && var_co_req_ready_c;

  always_comb begin
    co_var_req_c          = '0;
    co_var_req_c.opcode   = var_issue_c.instr.opcode;
    co_var_req_c.modifier = var_issue_c.instr.modifier;
    co_var_req_c.chunk    = var_chunk_q;
    co_var_req_c.last     = var_last_c;
    co_var_req_c.tag      = oc_cu_tag(var_issue_c);
    co_var_req_c.a        = var_word_c[SLOT_A];
    co_var_req_c.b        = var_word_c[SLOT_B];
    co_var_req_c.c        = var_word_c[SLOT_C];
    if (var_pair_c) begin
      for (int lane = 0; lane < CU_FP64_LANES; lane++) begin
        co_var_req_c.mask[2*lane]   = var_issue_c.exec_mask[var_chunk_q*CU_FP64_LANES+lane];
        co_var_req_c.mask[2*lane+1] = var_issue_c.exec_mask[var_chunk_q*CU_FP64_LANES+lane];
      end
    end else begin
      co_var_req_c.mask = var_issue_c.exec_mask[var_chunk_q[0]*OC_VAR_SLOTS+:OC_VAR_SLOTS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) var_chunk_q <= '0;
    else if (var_fire_c) var_chunk_q <= var_last_c ? '0 : var_chunk_q + 1'b1;
  end

  // ==========================================================================
  // Load-store: the two units leave in issue order
  // ==========================================================================

  logic      lsu_first_older_q;  // unit CU_LSU_BASE was allocated before CU_LSU_BASE + 1
  logic      lsu_head_c;
  logic      lsu_pass_c;
  logic      lsu_fire_c;
  oc_issue_t lsu_issue_c;

  assign lsu_head_c = !(cu_busy_q[CU_LSU_BASE] && (!cu_busy_q[CU_LSU_BASE+1] || lsu_first_older_q));

  // ---- killed instruction passes a live one ----
  // The younger unit goes first when only its CTA is killed. A killed CTA's
  // instruction then never waits for a live one that the load-store unit
  // holds, and the load-store unit can drop it while its stream is full.
  // Two instructions of one warp belong to one CTA, so a warp keeps its order.
  logic [1:0] lsu_killed_c;

  for (genvar unit = 0; unit < 2; unit++) begin : g_lsu_killed
    assign lsu_killed_c[unit] = lc_all_kill_l[cu_issue_q[CU_LSU_BASE+unit].cta];
  end

  assign lsu_pass_c = cu_ready_c[CU_LSU_BASE+32'(!lsu_head_c)] && lsu_killed_c[!lsu_head_c] &&
                      !lsu_killed_c[lsu_head_c];
  assign lsu_sel_c = lsu_pass_c ? !lsu_head_c : lsu_head_c;

  // The sub-core port orders its two sources by this flag, looked up per
  // unit ahead of the select rather than from the selected request.
  assign co_lsu_req_killed_c = lsu_killed_c[lsu_sel_c];

  assign lsu_issue_c = cu_issue_q[CU_LSU_BASE+32'(lsu_sel_c)];
  assign co_lsu_req_valid_c = cu_ready_c[CU_LSU_BASE+32'(lsu_sel_c)];
  assign lsu_fire_c = co_lsu_req_valid_c && lsu_co_req_ready_c;

  always_comb begin
    co_lsu_req_c = '0;
    co_lsu_req_c.op            = (lsu_issue_c.instr.opcode == OC_OP_ST)   ? OC_MEM_STORE :
                                 (lsu_issue_c.instr.opcode == OC_OP_ATOM) ? OC_MEM_ATOM  : OC_MEM_LOAD;
    co_lsu_req_c.space = oc_space_e'(lsu_issue_c.instr.sub[2:0]);
    co_lsu_req_c.atom = oc_atom_e'(lsu_issue_c.instr.modifier[2:0]);
    co_lsu_req_c.atom_unsigned = lsu_issue_c.instr.modifier[3];
    co_lsu_req_c.cta = lsu_issue_c.cta;
    co_lsu_req_c.wslot = lsu_issue_c.wslot;
    co_lsu_req_c.epoch = lsu_issue_c.epoch;
    co_lsu_req_c.seq = lsu_issue_c.seq;
    co_lsu_req_c.pc = lsu_issue_c.instr.pc;
    co_lsu_req_c.mask = lsu_issue_c.exec_mask;
    co_lsu_req_c.offset = lsu_issue_c.instr.imm;
    co_lsu_req_c.addr = lsu_word_c[SLOT_A];
    co_lsu_req_c.data = lsu_word_c[SLOT_B];
    co_lsu_req_c.cmp = lsu_word_c[SLOT_C];
    co_lsu_req_c.tag = oc_cu_tag(lsu_issue_c);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lsu_first_older_q <= 1'b0;
    else if (alloc_hit[CU_LSU_BASE]) lsu_first_older_q <= 1'b0;
    else if (alloc_hit[CU_LSU_BASE+1]) lsu_first_older_q <= 1'b1;
  end

  // ==========================================================================
  // Last chunk of every unit
  // ==========================================================================

  always_comb begin
    cu_finish_c = '0;
    cu_finish_c[CU_ALU_BASE+32'(alu_sel_q)] = alu_second_q;
    cu_finish_c[CU_SFU_UNIT] = sfu_fire_c && sfu_last_c;
    cu_finish_c[CU_VAR_UNIT] = var_fire_c && var_last_c;
    cu_finish_c[CU_LSU_BASE+32'(lsu_sel_c)] = lsu_fire_c;
  end

endmodule

// ============================================================================
// oc_launch_warps.sv : warp slots and register granules of one sub-core
// ============================================================================

module oc_launch_warps
  import oc_pkg::*;
#(
    parameter int unsigned SC_ID        = 0,
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned WARP_SLOTS   = 16
) (
    input logic clk,
    input logic rst_n,

    // setup: allocate warps and granules, zero their rows
    input  logic          al_wp_setup_start_l,
    input  oc_cta_t       al_wp_setup_cta_l,
    input  logic    [5:0] al_wp_setup_warps_l,
    input  logic    [3:0] al_wp_granules_l,
    output logic          wp_al_setup_busy_l,

    // kill of the CTA in setup
    input logic al_wp_abort_l,

    // warp start
    input  logic                      al_wp_init_start_l,
    input  oc_pc_t                    al_wp_init_pc_l,
    input  logic   [OC_THREADS_W-1:0] al_wp_init_threads_l,
    input  logic   [  OC_NREGS_W-1:0] al_wp_init_nregs_l,
    output logic                      wp_al_init_busy_l,

    // release of a CTA's warps
    input  logic    al_wp_free_start_l,
    input  oc_cta_t al_wp_free_cta_l,
    output logic    wp_al_free_busy_l,

    // free resources, registered
    output logic [ $clog2(WARP_SLOTS+1)-1:0] wp_al_free_slots_l,
    output logic [$clog2(OC_GRANULES+1)-1:0] wp_al_free_granules_l,

    // sub-core ports
    output logic          lc_sc_rf_zero_valid_l,
    output oc_rf_zero_t   lc_sc_rf_zero_l,
    input  logic          sc_lc_rf_zero_ready_w,
    output logic          lc_sc_warp_init_valid_l,
    output oc_warp_init_t lc_sc_warp_init_l,
    output logic          lc_sc_warp_free_valid_l,
    output oc_wslot_t     lc_sc_warp_free_wslot_l,
    input  logic          sc_lc_retire_valid_i,
    input  oc_wslot_t     sc_lc_retire_wslot_i,

    // slot tables
    output logic         [WARP_SLOTS-1:0] wp_all_owned_l,
    output logic         [WARP_SLOTS-1:0] wp_all_alive_l,
    output oc_cta_t      [WARP_SLOTS-1:0] wp_all_cta_l,
    output oc_cta_warp_t [WARP_SLOTS-1:0] wp_all_cta_warp_l
);

  localparam int unsigned SLOT_W = (WARP_SLOTS > 1) ? $clog2(WARP_SLOTS) : 1;
  localparam int unsigned ZERO_ROWS = 2 * OC_RF_BANKS;  // rows of one granule
  localparam int unsigned ZERO_W = $clog2(ZERO_ROWS);

  typedef enum logic [1:0] {
    SU_IDLE = 2'd0,
    SU_SLOT = 2'd1,
    SU_GRAN = 2'd2,
    SU_ZERO = 2'd3
  } setup_state_e;

  typedef logic [3:0] gran_count_t;

  // ---- slot tables ----
  logic            [  WARP_SLOTS-1:0] owned_q;
  logic            [  WARP_SLOTS-1:0] alive_q;
  oc_cta_t         [  WARP_SLOTS-1:0] cta_q;
  oc_cta_warp_t    [  WARP_SLOTS-1:0] cta_warp_q;
  oc_epoch_t       [  WARP_SLOTS-1:0] epoch_q;
  oc_granule_map_t [  WARP_SLOTS-1:0] map_q;
  gran_count_t     [  WARP_SLOTS-1:0] map_count_q;
  logic            [ OC_GRANULES-1:0] gran_free_q;

  // ---- setup engine ----
  setup_state_e                       su_state_q;
  oc_cta_t                            su_cta_q;
  logic            [             5:0] su_left_q;
  logic            [             5:0] su_index_q;
  logic            [             3:0] su_gran_count_q;
  logic            [             2:0] su_gran_index_q;
  logic            [      SLOT_W-1:0] su_slot_q;
  logic            [OC_GRANULE_W-1:0] su_gran_q;
  logic            [      ZERO_W-1:0] su_row_q;
  logic            [  WARP_SLOTS-1:0] slot_pick_onehot;
  logic            [      SLOT_W-1:0] slot_pick;
  logic            [ OC_GRANULES-1:0] gran_pick_onehot;
  logic            [OC_GRANULE_W-1:0] gran_pick;
  logic                               zero_fire_l;
  logic                               slot_take_l;
  logic                               gran_take_l;

  // ---- init engine ----
  logic            [  WARP_SLOTS-1:0] init_pending_q;
  logic                               init_go_q;
  logic            [  WARP_SLOTS-1:0] init_onehot;
  oc_wslot_t                          init_slot;
  logic            [      SLOT_W-1:0] init_index;
  logic            [             4:0] last_warp;

  // ---- free engine ----
  logic            [  WARP_SLOTS-1:0] free_pending_q;
  logic            [  WARP_SLOTS-1:0] free_onehot;
  oc_wslot_t                          free_slot;
  logic            [      SLOT_W-1:0] free_index;
  logic            [ OC_GRANULES-1:0] free_gran_mask;
  logic                               free_fire_l;
  logic            [  WARP_SLOTS-1:0] retire_onehot;

  // ---- slot and granule pick ----
  assign slot_pick_onehot = ~owned_q & (owned_q + 1'b1);
  assign gran_pick_onehot = gran_free_q & (~gran_free_q + 1'b1);

  always_comb begin
    slot_pick = '0;
    for (int w = 0; w < WARP_SLOTS; w++) if (slot_pick_onehot[w]) slot_pick = SLOT_W'(w);
    gran_pick = '0;
    for (int g = 0; g < OC_GRANULES; g++) if (gran_pick_onehot[g]) gran_pick = OC_GRANULE_W'(g);
  end

  // ---- setup sequence ----
  // A kill stops the sequence before its next slot or granule, or after the
  // zero row at the port has been taken.
  assign zero_fire_l = (su_state_q == SU_ZERO) && sc_lc_rf_zero_ready_w;
  assign slot_take_l = (su_state_q == SU_SLOT) && !al_wp_abort_l;
  assign gran_take_l = (su_state_q == SU_GRAN) && !al_wp_abort_l;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      su_state_q      <= SU_IDLE;
      su_cta_q        <= '0;
      su_left_q       <= '0;
      su_index_q      <= '0;
      su_gran_count_q <= '0;
      su_gran_index_q <= '0;
      su_slot_q       <= '0;
      su_gran_q       <= '0;
      su_row_q        <= '0;
    end else begin
      case (su_state_q)
        SU_IDLE: begin
          if (al_wp_setup_start_l && (al_wp_setup_warps_l != '0)) begin
            su_state_q      <= SU_SLOT;
            su_cta_q        <= al_wp_setup_cta_l;
            su_left_q       <= al_wp_setup_warps_l;
            su_index_q      <= 6'(SC_ID);
            su_gran_count_q <= al_wp_granules_l;
          end
        end
        SU_SLOT: begin
          su_slot_q       <= slot_pick;
          su_gran_index_q <= '0;
          su_state_q      <= al_wp_abort_l ? SU_IDLE : SU_GRAN;
        end
        SU_GRAN: begin
          su_gran_q  <= gran_pick;
          su_row_q   <= '0;
          su_state_q <= al_wp_abort_l ? SU_IDLE : SU_ZERO;
        end
        SU_ZERO: begin
          if (zero_fire_l) begin
            su_row_q <= su_row_q + 1'b1;
            if (al_wp_abort_l) begin
              su_state_q <= SU_IDLE;
            end else if (su_row_q == ZERO_W'(ZERO_ROWS - 1)) begin
              su_gran_index_q <= su_gran_index_q + 1'b1;
              if (4'(su_gran_index_q) + 4'd1 < su_gran_count_q) begin
                su_state_q <= SU_GRAN;
              end else if (su_left_q == 6'd1) begin
                su_state_q <= SU_IDLE;
              end else begin
                su_left_q  <= su_left_q - 1'b1;
                su_index_q <= su_index_q + 6'(NUM_SUBCORES);
                su_state_q <= SU_SLOT;
              end
            end
          end
        end
        default: su_state_q <= SU_IDLE;
      endcase
    end
  end

  assign wp_al_setup_busy_l    = (su_state_q != SU_IDLE);
  assign lc_sc_rf_zero_valid_l = (su_state_q == SU_ZERO);
  always_comb begin
    lc_sc_rf_zero_l          = '0;
    lc_sc_rf_zero_l.loc.bank = OC_RF_BANK_W'(su_row_q);
    lc_sc_rf_zero_l.loc.row  = {su_gran_q, su_row_q[ZERO_W-1]};
  end

  // ---- init sequence ----
  assign init_onehot = init_pending_q & (~init_pending_q + 1'b1);
  assign last_warp   = 5'((12'(al_wp_init_threads_l) - 12'd1) >> 5);

  always_comb begin
    init_slot = '0;
    for (int w = 0; w < WARP_SLOTS; w++) if (init_onehot[w]) init_slot = OC_WSLOT_W'(w);
    init_index = init_slot[SLOT_W-1:0];
  end

  assign lc_sc_warp_init_valid_l = init_go_q && (init_pending_q != '0) && !al_wp_abort_l;
  always_comb begin
    lc_sc_warp_init_l          = '0;
    lc_sc_warp_init_l.wslot    = init_slot;
    lc_sc_warp_init_l.cta      = cta_q[init_index];
    lc_sc_warp_init_l.epoch    = epoch_q[init_index];
    lc_sc_warp_init_l.cta_warp = cta_warp_q[init_index];
    lc_sc_warp_init_l.pc       = al_wp_init_pc_l;
    lc_sc_warp_init_l.granules = map_q[init_index];
    lc_sc_warp_init_l.nregs    = al_wp_init_nregs_l;
    lc_sc_warp_init_l.live     = '1;
    if ((cta_warp_q[init_index] == last_warp) && (al_wp_init_threads_l[4:0] != '0)) begin
      lc_sc_warp_init_l.live = ~('1 << al_wp_init_threads_l[4:0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_go_q <= 1'b0;
    else if (al_wp_init_start_l) init_go_q <= 1'b1;
    else if (init_pending_q == '0) init_go_q <= 1'b0;
  end

  assign wp_al_init_busy_l = init_go_q;

  // ---- free sequence ----
  assign free_onehot = free_pending_q & (~free_pending_q + 1'b1);
  assign free_fire_l = (free_pending_q != '0);

  always_comb begin
    free_slot = '0;
    for (int w = 0; w < WARP_SLOTS; w++) if (free_onehot[w]) free_slot = OC_WSLOT_W'(w);
    free_index = free_slot[SLOT_W-1:0];
    free_gran_mask = '0;
    for (int k = 0; k < OC_WARP_GRANULES; k++) begin
      if (4'(k) < map_count_q[free_index]) free_gran_mask[map_q[free_index][k]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pending_q <= '0;
    end else if (al_wp_free_start_l) begin
      for (int w = 0; w < WARP_SLOTS; w++) begin
        free_pending_q[w] <= owned_q[w] && (cta_q[w] == al_wp_free_cta_l);
      end
    end else if (free_fire_l) begin
      free_pending_q <= free_pending_q & ~free_onehot;
    end
  end

  assign wp_al_free_busy_l       = (free_pending_q != '0);
  assign lc_sc_warp_free_valid_l = free_fire_l;
  assign lc_sc_warp_free_wslot_l = free_slot;

  // ---- slot state ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q        <= '0;
      alive_q        <= '0;
      cta_q          <= '0;
      cta_warp_q     <= '0;
      epoch_q        <= '0;
      map_q          <= '0;
      map_count_q    <= '0;
      gran_free_q    <= '1;
      init_pending_q <= '0;
    end else begin
      // free a slot, retire a warp, start a warp
      owned_q        <= owned_q & ~(free_fire_l ? free_onehot : '0);
      alive_q        <= alive_q & ~(free_fire_l ? free_onehot : '0) & ~retire_onehot;
      init_pending_q <= init_pending_q & ~(lc_sc_warp_init_valid_l ? init_onehot : '0);
      for (int w = 0; w < WARP_SLOTS; w++) begin
        if (free_fire_l && free_onehot[w]) epoch_q[w] <= epoch_q[w] + 1'b1;
      end

      // A killed CTA starts none of its warps, because the rows of its
      // granules may not all have been zeroed.
      if (al_wp_abort_l) init_pending_q <= '0;

      // allocate a slot
      if (slot_take_l) begin
        owned_q[slot_pick]        <= 1'b1;
        alive_q[slot_pick]        <= 1'b1;
        cta_q[slot_pick]          <= su_cta_q;
        cta_warp_q[slot_pick]     <= OC_CTA_WARP_W'(su_index_q);
        map_q[slot_pick]          <= '0;
        map_count_q[slot_pick]    <= '0;
        init_pending_q[slot_pick] <= 1'b1;
      end

      // allocate a granule
      if (gran_take_l) begin
        map_q[su_slot_q][su_gran_index_q] <= gran_pick;
        map_count_q[su_slot_q]            <= 4'(su_gran_index_q) + 4'd1;
      end

      gran_free_q <= (gran_free_q | (free_fire_l ? free_gran_mask : '0))
          & ~(gran_take_l ? gran_pick_onehot : '0);
    end
  end

  always_comb begin
    for (int w = 0; w < WARP_SLOTS; w++) begin
      retire_onehot[w] = sc_lc_retire_valid_i && (sc_lc_retire_wslot_i == OC_WSLOT_W'(w));
    end
  end

  // ---- free counts ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_al_free_slots_l    <= ($clog2(WARP_SLOTS+1))'(WARP_SLOTS);
      wp_al_free_granules_l <= ($clog2(OC_GRANULES+1))'(OC_GRANULES);
    end else begin
      wp_al_free_slots_l    <= ($clog2(WARP_SLOTS+1))'($countones(~owned_q));
      wp_al_free_granules_l <= ($clog2(OC_GRANULES+1))'($countones(gran_free_q));
    end
  end

  assign wp_all_owned_l    = owned_q;
  assign wp_all_alive_l    = alive_q;
  assign wp_all_cta_l      = cta_q;
  assign wp_all_cta_warp_l = cta_warp_q;

endmodule

// ============================================================================
// oc_l1_lookup.sv : m2 tag compare and request decision
// ============================================================================

module oc_l1_lookup
  import oc_pkg::*;
  import oc_l1_pkg::*;
#(
    parameter int unsigned TAG_W = 20
) (
    // ---- request in m2 ----
    input  oc_l1_kind_e                          l1_lk_kind_m2,
    input  logic          [TAG_W-1:0]            l1_lk_tag_m2,
    // ---- tags of its set ----
    input  logic          [      3:0][TAG_W-1:0] tag_lk_tags_m2,
    input  logic          [      3:0]            tag_lk_valid_m2,
    input  logic          [      3:0]            tag_lk_reserved_m2,
    input  logic                                 tag_lk_victim_ok_m2,
    // ---- miss, write and exclusive resources ----
    input  logic                                 mshr_lk_hit_m2,
    input  logic                                 mshr_lk_full_m2,
    input  logic                                 mshr_lk_free_m2,
    input  logic                                 wr_lk_ready_m2,
    input  logic                                 wr_lk_ready_live_m2,
    input  logic                                 wr_lk_excl_ready_m2,
    input  logic                                 wr_lk_pending_m2,
    input  logic                                 wr_lk_own_pending_m2,
    input  logic                                 wr_lk_inv_a,
    input  logic                                 ex_lk_ready_m2,
    input  logic                                 ex_lk_seq_hit_m2,
    // ---- park queue and containment ----
    input  logic                                 pk_lk_order_m2,
    input  logic                                 pk_lk_store_order_m2,
    input  logic                                 pk_lk_alloc_turn_m2,
    input  logic                                 pk_lk_own_store_m2,
    input  logic                                 port_lk_own_store_m2,
    input  logic                                 lc_lk_kill_m2,
    input  logic                                 lc_lk_kept_m2,
    input  logic                                 pr_lk_ready_m2,
    // ---- decision ----
    output logic                                 lk_l1_hit_m2,
    output logic          [      1:0]            lk_l1_hit_way_m2,
    output logic                                 lk_l1_reserved_m2,
    output logic                                 lk_l1_ok_m2,
    output logic                                 lk_l1_merge_m2,
    output logic                                 lk_l1_alloc_m2,
    output logic                                 lk_l1_store_m2,
    output logic                                 lk_l1_atom_read_m2,
    output logic                                 lk_l1_atom_write_m2,
    output oc_l1_access_e                        lk_l1_access_m2,
    output logic                                 lk_l1_park_m2,
    output logic                                 lk_l1_defer_m2,
    output oc_l1_wait_e                          lk_l1_wait_m2,
    output logic                                 lk_l1_probe_m2,
    output logic                                 lk_l1_probe_wait_m2,
    output logic                                 lk_l1_drop_fill_m2
);

  logic [3:0] tag_eq;

  // ---- tag compare ----
  always_comb begin
    lk_l1_hit_way_m2 = '0;
    for (int way = 0; way < 4; way++) begin
      tag_eq[way] = (tag_lk_tags_m2[way] == l1_lk_tag_m2);
      if (tag_eq[way] && tag_lk_valid_m2[way]) lk_l1_hit_way_m2 = 2'(way);
    end
  end

  assign lk_l1_hit_m2      = |(tag_eq & tag_lk_valid_m2);
  assign lk_l1_reserved_m2 = |(tag_eq & tag_lk_reserved_m2);

  // ---- decision ----
  // A request either completes (ok), parks with what it waits for, or stays
  // in m2 for a resource that frees without other requests (m3, the store
  // buffer of a killed CTA's store, the exclusive reader, the probe queue).
  // A killed CTA's loads and exclusive reads never park. A kept load reads a
  // hit or probes, and other loads of the CTA are answered without data.
  // Every store parks behind an older parked store, so stores reach AXI in
  // port order. With no older store parked, a killed CTA's store is written
  // past any fill of its line, which then installs nothing, and it parks
  // when the write tracker or store buffer is full, so m2 stays free for
  // other killed CTAs.
  always_comb begin
    lk_l1_ok_m2         = 1'b0;
    lk_l1_merge_m2      = 1'b0;
    lk_l1_alloc_m2      = 1'b0;
    lk_l1_store_m2      = 1'b0;
    lk_l1_access_m2     = ACC_NONE;
    lk_l1_atom_read_m2  = 1'b0;
    lk_l1_atom_write_m2 = 1'b0;
    lk_l1_park_m2       = 1'b0;
    lk_l1_defer_m2      = 1'b0;
    lk_l1_wait_m2       = WAIT_LINE;
    lk_l1_probe_m2      = 1'b0;
    lk_l1_probe_wait_m2 = 1'b0;
    lk_l1_drop_fill_m2  = 1'b0;
    case (l1_lk_kind_m2)
      OC_L1_LOAD: begin
        if (lc_lk_kill_m2) begin
          if (!lc_lk_kept_m2) begin
            lk_l1_ok_m2     = 1'b1;
            lk_l1_access_m2 = ACC_DROP;
          end else if (lk_l1_hit_m2) begin
            lk_l1_ok_m2     = 1'b1;
            lk_l1_access_m2 = ACC_L1_READ;
          end else begin
            lk_l1_ok_m2         = pr_lk_ready_m2;
            lk_l1_probe_m2      = pr_lk_ready_m2;
            lk_l1_probe_wait_m2 = !pr_lk_ready_m2;
          end
        end else if (pk_lk_order_m2) begin
          lk_l1_park_m2 = 1'b1;
          lk_l1_wait_m2 = WAIT_ORDER;
        end else if (ex_lk_seq_hit_m2) begin
          lk_l1_park_m2 = 1'b1;
        end else if (lk_l1_hit_m2) begin
          lk_l1_ok_m2     = 1'b1;
          lk_l1_access_m2 = ACC_L1_READ;
        end else if (mshr_lk_hit_m2) begin
          lk_l1_ok_m2    = !mshr_lk_full_m2;
          lk_l1_merge_m2 = !mshr_lk_full_m2;
          lk_l1_park_m2  = mshr_lk_full_m2;
        end else if (lk_l1_reserved_m2 || wr_lk_pending_m2 || !tag_lk_victim_ok_m2) begin
          lk_l1_park_m2 = 1'b1;
        end else if (!mshr_lk_free_m2 || !pk_lk_alloc_turn_m2) begin
          lk_l1_park_m2 = 1'b1;
          lk_l1_wait_m2 = WAIT_MSHR;
        end else begin
          lk_l1_ok_m2    = 1'b1;
          lk_l1_alloc_m2 = 1'b1;
        end
      end
      // A store waits for a fill or serve of its line, then looks the tag up again.
      OC_L1_STORE: begin
        if (pk_lk_store_order_m2) begin
          lk_l1_park_m2 = 1'b1;
          lk_l1_wait_m2 = WAIT_ORDER;
        end else if (lc_lk_kill_m2) begin
          lk_l1_ok_m2        = wr_lk_ready_m2;
          lk_l1_store_m2     = wr_lk_ready_m2;
          lk_l1_access_m2    = (lk_l1_hit_m2 && wr_lk_ready_m2) ? ACC_L1_WRITE : ACC_NONE;
          lk_l1_drop_fill_m2 = !lk_l1_hit_m2 && wr_lk_ready_m2;
          lk_l1_park_m2      = !wr_lk_ready_m2;
          lk_l1_wait_m2      = WAIT_WRITE;
        end else if (pk_lk_order_m2) begin
          lk_l1_park_m2 = 1'b1;
          lk_l1_wait_m2 = WAIT_ORDER;
        end else if (ex_lk_seq_hit_m2 || mshr_lk_hit_m2 || lk_l1_reserved_m2) begin
          lk_l1_park_m2 = 1'b1;
        end else if (!wr_lk_ready_live_m2) begin
          lk_l1_park_m2 = 1'b1;
          lk_l1_wait_m2 = WAIT_WRITE;
        end else begin
          lk_l1_ok_m2     = 1'b1;
          lk_l1_store_m2  = 1'b1;
          lk_l1_access_m2 = lk_l1_hit_m2 ? ACC_L1_WRITE : ACC_NONE;
        end
      end
      OC_L1_SMEM_READ: begin
        lk_l1_ok_m2     = 1'b1;
        lk_l1_access_m2 = ACC_SMEM_READ;
      end
      OC_L1_SMEM_WRITE: begin
        lk_l1_ok_m2     = 1'b1;
        lk_l1_access_m2 = ACC_SMEM_WRITE;
      end
      // The exclusive read of an atomic waits, like a store, for a fill or
      // write of its line, and drops the line from the L1 as it leaves. A
      // cycle with a write-error invalidate leaves the tag port to it. A
      // retry of a sequence passes the requests parked on its line, which
      // wait for the sequence to end. A killed CTA's exclusive read passes
      // other CTAs' requests of its line and marks a pending fill not to
      // install. Behind a store of its own CTA to the line, in front of m2,
      // parked or still unanswered, it steps aside into the wait register
      // beside m2 and comes back after that CTA's next write response of
      // the line, so the atomic reads the store's data.
      OC_L1_ATOM_READ: begin
        if (lc_lk_kill_m2 && (port_lk_own_store_m2 || pk_lk_own_store_m2
                              || wr_lk_own_pending_m2)) begin
          lk_l1_defer_m2 = 1'b1;
        end else if (lc_lk_kill_m2) begin
          lk_l1_ok_m2        = ex_lk_ready_m2 && !wr_lk_inv_a;
          lk_l1_atom_read_m2 = ex_lk_ready_m2 && !wr_lk_inv_a;
          lk_l1_drop_fill_m2 = ex_lk_ready_m2 && !wr_lk_inv_a && !lk_l1_hit_m2;
        end else if (pk_lk_order_m2 && !ex_lk_seq_hit_m2) begin
          lk_l1_park_m2 = 1'b1;
          lk_l1_wait_m2 = WAIT_ORDER;
        end else if (mshr_lk_hit_m2 || lk_l1_reserved_m2 || wr_lk_pending_m2) begin
          lk_l1_park_m2 = 1'b1;
        end else if (ex_lk_ready_m2 && !wr_lk_inv_a) begin
          lk_l1_ok_m2        = 1'b1;
          lk_l1_atom_read_m2 = 1'b1;
        end
      end
      // The exclusive write drops a hit line and marks a fill of its line not
      // to install, as the sequence of a killed CTA stops holding the line
      // at the read's answer and a live load may fill it in between.
      OC_L1_ATOM_WRITE: begin
        if (wr_lk_excl_ready_m2 && !(lk_l1_hit_m2 && wr_lk_inv_a)) begin
          lk_l1_ok_m2         = 1'b1;
          lk_l1_store_m2      = 1'b1;
          lk_l1_atom_write_m2 = 1'b1;
          lk_l1_drop_fill_m2  = !lk_l1_hit_m2 && (mshr_lk_hit_m2 || lk_l1_reserved_m2);
        end
      end
      default: begin
        lk_l1_ok_m2     = 1'b1;
        lk_l1_access_m2 = ACC_ERROR;
      end
    endcase
  end

endmodule

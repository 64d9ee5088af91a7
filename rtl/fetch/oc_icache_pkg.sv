// ============================================================================
// oc_icache_pkg.sv : instruction-cache geometry, local types, replacement
// ============================================================================

package oc_icache_pkg;

  import oc_pkg::*;

  // ---- geometry ----
  localparam int unsigned OC_IC_WAYS = 4;
  localparam int unsigned OC_IC_WAY_W = 2;
  localparam int unsigned OC_IC_SETS = 64;
  localparam int unsigned OC_IC_SET_W = 6;
  localparam int unsigned OC_IC_TAG_W = OC_LINE_ADDR_W - OC_IC_SET_W;
  localparam int unsigned OC_IC_BANKS = OC_LINE_W / OC_SECTOR_W;
  localparam int unsigned OC_IC_BANK_W = 2;
  localparam int unsigned OC_IC_ROW_W = OC_IC_SET_W + OC_IC_WAY_W;
  localparam int unsigned OC_IC_ROWS = OC_IC_SETS * OC_IC_WAYS;
  localparam int unsigned OC_IC_ENTRIES = 2 ** OC_IC_MISS_W;
  localparam int unsigned OC_IC_PLRU_W = OC_IC_WAYS - 1;
  localparam int unsigned OC_IC_SECTOR_OFS = 5;  // byte address bit of the sector index

  typedef logic [OC_IC_SET_W-1:0] oc_ic_set_t;
  typedef logic [OC_IC_WAY_W-1:0] oc_ic_way_t;
  typedef logic [OC_IC_TAG_W-1:0] oc_ic_tag_t;
  typedef logic [OC_IC_BANK_W-1:0] oc_ic_bank_t;
  typedef logic [OC_IC_ROW_W-1:0] oc_ic_row_t;
  typedef logic [OC_IC_MISS_W-1:0] oc_ic_entry_t;
  typedef logic [OC_IC_PLRU_W-1:0] oc_ic_plru_t;

  // Set state a missing lookup sees when it picks a victim
  typedef struct packed {
    logic [OC_IC_WAYS-1:0] valid;
    logic [OC_IC_WAYS-1:0] pend;
    oc_ic_plru_t           plru;
  } oc_ic_set_state_t;

  // Allocation result of one missing lookup
  typedef struct packed {
    logic       alloc;
    logic       has_way;
    oc_ic_way_t way;
  } oc_ic_alloc_t;

  // Refill beat write into one sector bank
  typedef struct packed {
    oc_ic_bank_t            bank;
    oc_ic_row_t             row;
    logic [OC_SECTOR_W-1:0] data;
  } oc_ic_data_wr_t;

  // Tag write into every port copy
  typedef struct packed {
    oc_ic_set_t set;
    oc_ic_way_t way;
    oc_ic_tag_t tag;
  } oc_ic_tag_wr_t;

  // Miss entry retirement: the reserved way is released and maybe made valid
  typedef struct packed {
    oc_ic_set_t set;
    oc_ic_way_t way;
    logic       has_way;
    logic       install;
  } oc_ic_retire_t;

  // Each helper takes one field of the line address.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic oc_ic_set_t oc_ic_line_set(oc_line_addr_t line);
    return line[OC_IC_SET_W-1:0];
  endfunction

  function automatic oc_ic_tag_t oc_ic_line_tag(oc_line_addr_t line);
    return line[OC_LINE_ADDR_W-1:OC_IC_SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- tree pseudo-LRU ----
  // Bit 0 picks the half (0: ways 0-1), bit 1 the way in the low half,
  // bit 2 the way in the high half. The bits point at the next victim.
  function automatic oc_ic_plru_t oc_ic_plru_touch(oc_ic_plru_t plru, oc_ic_way_t way);
    oc_ic_plru_t next;
    next = plru;
    next[0] = !way[1];
    if (way[1]) next[2] = !way[0];
    else next[1] = !way[0];
    return next;
  endfunction

  // Victim among the ways not in busy; busy must not be all ones
  function automatic oc_ic_way_t oc_ic_plru_victim(oc_ic_plru_t plru, logic [OC_IC_WAYS-1:0] busy);
    logic low_free;
    logic high_free;
    logic pick_high;
    logic pick_odd;
    low_free  = !(busy[0] && busy[1]);
    high_free = !(busy[2] && busy[3]);
    pick_high = plru[0] ? high_free : !low_free;
    if (pick_high) pick_odd = plru[2] ? !busy[3] : busy[2];
    else pick_odd = plru[1] ? !busy[1] : busy[0];
    return {pick_high, pick_odd};
  endfunction

endpackage

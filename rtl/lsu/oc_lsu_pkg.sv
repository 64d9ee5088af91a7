// ============================================================================
// oc_lsu_pkg.sv : load-store unit internal types
// ============================================================================

package oc_lsu_pkg;

  import oc_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned LSU_KEY_W = OC_WORD_W - OC_LINE_OFS_W;  // line index in a window
  localparam int unsigned LSU_WOFS_W = 5;  // word inside a line, bank of a shared row
  localparam int unsigned LSU_NUM_WIN = OC_NUM_GWIN + 1;  // global windows and the stack
  localparam int unsigned LSU_WIN_W = 3;
  localparam int unsigned LSU_STORE_CREDITS = 16;  // global stores per sub-core in flight
  localparam int unsigned LSU_STORE_KILL_CREDITS = 4;  // store credits above them, kept stores only
  localparam int unsigned LSU_WRTRACK_DEPTH = 60;  // store lines awaiting a response
  localparam int unsigned LSU_RET_DEPTH = 2;  // load returns queued per sub-core
  localparam int unsigned LSU_KILL_CREDITS = 4;  // return credits above the live ones, killed only
  localparam int unsigned LSU_LIVE_CREDITS_MAX = 32;  // return credits per sub-core, live loads
  localparam int unsigned LSU_DROP_SOURCES = 6;  // sources of oc_lsu_retire
  localparam int unsigned LSU_SMEM_LIMIT_W = OC_SMEM_BYTES_W;

  localparam logic [LSU_WIN_W-1:0] LSU_WIN_STACK = LSU_WIN_W'(OC_NUM_GWIN);
  localparam logic [OC_WIN_SIZE_W-1:0] LSU_WORD_BYTES = 4;

  typedef logic [OC_LANES-1:0][LSU_KEY_W-1:0] oc_lsu_keys_t;
  typedef logic [OC_LANES-1:0][LSU_WOFS_W-1:0] oc_lsu_wofs_t;
  typedef logic [OC_SMEM_BANKS-1:0][OC_ARRAY_ROW_W-1:0] oc_lsu_rows_t;

  // Access path after the checks
  typedef enum logic [1:0] {
    LSU_PATH_NONE   = 2'd0,  // no access: fault, empty mask or operation not built
    LSU_PATH_GLOBAL = 2'd1,
    LSU_PATH_SHARED = 2'd2
  } oc_lsu_path_e;

  // Instruction identity, carried to faults and events
  typedef struct packed {
    oc_sc_t    sc;
    oc_cta_t   cta;
    oc_wslot_t wslot;
    oc_seq_t   seq;
    oc_pc_t    pc;
  } oc_lsu_id_t;


  // Instruction dropped before the L1, retired without access
  typedef struct packed {
    oc_sc_t     sc;
    oc_wslot_t  wslot;
    logic       entered;   // clear once a beat of it has entered
    logic       load;
    logic       store;
    logic       to_stack;
    oc_wb_tag_t tag;
  } oc_lsu_drop_t;

  // ==========================================================================
  // CTA window view for one instruction
  // ==========================================================================

  typedef struct packed {
    logic                        global_space;   // G0..G3 or the stack region
    logic                        shared_space;
    logic [OC_WIN_SIZE_W-1:0]    limit;          // size - 4
    logic                        limit_ok;       // size >= 4
    logic                        read;
    logic                        write;
    oc_line_addr_t               base_line;
    logic [LSU_SMEM_LIMIT_W-1:0] smem_limit;
    logic                        smem_ok;
    logic [OC_SMEM_ROW_W-1:0]    smem_row_base;
  } oc_lsu_win_t;

  // ==========================================================================
  // Pipeline payloads
  // ==========================================================================

  // Accepted request with its port
  typedef struct packed {
    oc_sc_t        sc;
    oc_mem_op_e    op;
    oc_space_e     space;
    oc_atom_e      atom;
    logic          atom_unsigned;
    oc_cta_t       cta;
    oc_wslot_t     wslot;
    oc_seq_t       seq;
    oc_pc_t        pc;
    oc_lane_mask_t mask;
    logic [31:0]   offset;
    oc_warp_data_t addr;
    oc_warp_data_t data;
    oc_warp_data_t cmp;
    oc_wb_tag_t    tag;
  } oc_lsu_acc_t;

  // Checked instruction into the coalescer
  typedef struct packed {
    oc_lsu_id_t    id;
    oc_lsu_path_e  path;
    logic          load;           // returns data: load, fill, atomic
    logic          store;          // store or spill
    logic          atomic;         // shared atomic, read and write passes
    logic          gatom;          // global atomic, exclusive sequences
    oc_atom_e      atom;
    logic          atom_unsigned;
    logic          to_stack;
    oc_cause_e     cause;
    oc_lane_mask_t fault_lanes;
    oc_lane_mask_t mask;
    oc_line_addr_t base_line;
    oc_lsu_keys_t  key;            // line index (global) or array row (shared)
    oc_lsu_wofs_t  wofs;
    oc_warp_data_t data;
    oc_warp_data_t cmp;
    oc_wb_tag_t    tag;
  } oc_lsu_chk_t;

  // One line or pass of an instruction
  typedef struct packed {
    oc_lsu_id_t               id;
    oc_lsu_path_e             path;
    logic                     load;
    logic                     store;
    logic                     atomic;
    logic                     gatom;
    logic                     to_stack;
    oc_wb_tag_t               tag;
    logic                     first;
    logic                     last;
    oc_cause_e                cause;
    oc_lane_mask_t            fault_lanes;
    logic [OC_LDT_W-1:0]      ldt_idx;
    oc_lane_mask_t            lanes;
    oc_line_addr_t            base_line;
    logic [LSU_KEY_W-1:0]     key;
    logic [OC_SMEM_BANKS-1:0] bank_en;
    oc_lsu_rows_t             bank_row;
    oc_lsu_wofs_t             wofs;
    oc_warp_data_t            data;
  } oc_lsu_beat_t;

  // Kept load line that waits beside m4
  typedef struct packed {
    oc_lsu_id_t           id;
    logic                 first;
    logic [OC_LDT_W-1:0]  ldt_idx;
    oc_lane_mask_t        lanes;
    oc_line_addr_t        base_line;
    logic [LSU_KEY_W-1:0] key;
  } oc_lsu_side_t;

  // L1 request with its bookkeeping
  typedef struct packed {
    oc_lsu_id_t    id;
    oc_lsu_path_e  path;
    logic          load;
    logic          store;
    logic          atomic;
    logic          gatom;
    logic          to_stack;
    oc_wb_tag_t    tag;
    logic          first;
    logic          last;
    oc_cause_e     cause;
    oc_lane_mask_t fault_lanes;
    oc_l1_req_t    req;
  } oc_lsu_out_t;

  // Global atomic handed to the exclusive sequencer
  typedef struct packed {
    oc_lsu_id_t          id;
    oc_atom_e            atom;
    logic                atom_unsigned;
    logic [OC_LDT_W-1:0] ldt_idx;
    oc_lane_mask_t       mask;
    oc_line_addr_t       base_line;
    oc_lsu_keys_t        key;
    oc_lsu_wofs_t        wofs;
    oc_warp_data_t       data;
    oc_warp_data_t       cmp;
  } oc_lsu_gatom_t;

  // Lanes of one atomic line back to the load table
  typedef struct packed {
    logic [OC_LDT_W-1:0] ldt_idx;
    oc_lane_mask_t       lanes;
    logic                write;    // lanes take data; clear when stopped or failed
    oc_warp_data_t       data;     // value each lane saw
  } oc_lsu_gatom_ret_t;

  // Load-table entry, static part
  typedef struct packed {
    oc_lsu_id_t id;
    logic       to_stack;
    oc_wb_tag_t tag;
  } oc_lsu_ldt_info_t;

  // Lanes of one global line: the leader's line index and every lane on it
  typedef struct packed {
    logic [LSU_KEY_W-1:0] key;
    oc_lane_mask_t        lanes;
  } oc_lsu_line_t;

  // Write-tracker entry, one store line
  typedef struct packed {
    oc_lsu_id_t    id;
    oc_lane_mask_t lanes;
    logic          last;
  } oc_lsu_wr_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Return credits of live loads in a load-table slice. The cap keeps the
  // return path's share of the drain bound short.
  function automatic int unsigned oc_lsu_live_credits(int unsigned slice);
    return (slice < LSU_LIVE_CREDITS_MAX) ? slice : LSU_LIVE_CREDITS_MAX;
  endfunction

  // New word of a shared atomic
  function automatic logic [OC_WORD_W-1:0] oc_lsu_atom_op(
      oc_atom_e op, logic is_unsigned, logic [OC_WORD_W-1:0] old, logic [OC_WORD_W-1:0] value,
      logic [OC_WORD_W-1:0] compare);
    logic less;
    less = is_unsigned ? (old < value) : ($signed(old) < $signed(value));
    case (op)
      OC_ATOM_ADD:  return old + value;
      OC_ATOM_MIN:  return less ? old : value;
      OC_ATOM_MAX:  return less ? value : old;
      OC_ATOM_AND:  return old & value;
      OC_ATOM_OR:   return old | value;
      OC_ATOM_XOR:  return old ^ value;
      OC_ATOM_EXCH: return value;
      default:      return (old == compare) ? value : old;
    endcase
  endfunction

  // Lowest set bit as a one-hot vector, by a log-depth prefix OR
  function automatic oc_lane_mask_t oc_lsu_first_one(oc_lane_mask_t vec);
    oc_lane_mask_t below;
    below = vec;
    for (int step = 1; step < OC_LANES; step = step * 2) begin
      below = below | (below << step);
    end
    return vec & ~(below << 1);
  endfunction

  // Killed, and no fault of it can replace the record
  function automatic logic oc_lsu_dead(logic killed, oc_rec_t rec, oc_sc_t sc, oc_wslot_t wslot,
                                       oc_seq_t seq);
    return killed && !oc_rec_kept(rec, sc, wslot, seq);
  endfunction

  // The same for an instruction identity, looked up in the kill and record
  // arrays. The PC is not needed.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic oc_lsu_id_dead(logic [OC_CTA_SLOTS-1:0] kill,
                                          oc_rec_t [OC_CTA_SLOTS-1:0] rec, oc_lsu_id_t id);
    return oc_lsu_dead(kill[id.cta], rec[id.cta], id.sc, id.wslot, id.seq);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Fault record of an instruction
  function automatic oc_fault_t oc_lsu_fault_of(oc_lsu_id_t id, oc_cause_e cause,
                                                oc_lane_mask_t lanes);
    oc_fault_t fault;
    fault.cta   = id.cta;
    fault.sc    = id.sc;
    fault.wslot = id.wslot;
    fault.seq   = id.seq;
    fault.pc    = id.pc;
    fault.cause = cause;
    fault.lanes = lanes;
    return fault;
  endfunction

  // A kept instruction that is checked off the stream: a shared access or a
  // global load or fill. A global store, spill or atomic keeps its place,
  // because its writes or its exclusive sequence must follow the stream.
  function automatic logic oc_lsu_side(logic killed, oc_rec_t rec, oc_sc_t sc, oc_wslot_t wslot,
                                       oc_seq_t seq, oc_mem_op_e op, oc_space_e space);
    logic in_place;
    in_place = (op inside {OC_MEM_STORE, OC_MEM_SPILL, OC_MEM_ATOM}) && (space != OC_SPACE_SHARED);
    return killed && oc_rec_kept(rec, sc, wslot, seq) && !in_place;
  endfunction

  // Drop record of an instruction that has sent nothing
  function automatic oc_lsu_drop_t oc_lsu_drop_of(oc_sc_t sc, oc_wslot_t wslot, oc_mem_op_e op,
                                                  oc_wb_tag_t tag);
    oc_lsu_drop_t rec;
    rec.sc       = sc;
    rec.wslot    = wslot;
    rec.entered  = 1'b1;
    rec.load     = op inside {OC_MEM_LOAD, OC_MEM_FILL, OC_MEM_ATOM};
    rec.store    = op inside {OC_MEM_STORE, OC_MEM_SPILL};
    rec.to_stack = op == OC_MEM_FILL;
    rec.tag      = tag;
    return rec;
  endfunction

  // Access record of a request picked at a sub-core port. The epoch is
  // not carried, because write-back checks it on the return.
  // verilator lint_off UNUSEDSIGNAL
  function automatic oc_lsu_acc_t oc_lsu_acc_of(oc_lsu_req_t req, oc_sc_t sc);
    oc_lsu_acc_t acc;
    acc.sc            = sc;
    acc.op            = req.op;
    acc.space         = req.space;
    acc.atom          = req.atom;
    acc.atom_unsigned = req.atom_unsigned;
    acc.cta           = req.cta;
    acc.wslot         = req.wslot;
    acc.seq           = req.seq;
    acc.pc            = req.pc;
    acc.mask          = req.mask;
    acc.offset        = req.offset;
    acc.addr          = req.addr;
    acc.data          = req.data;
    acc.cmp           = req.cmp;
    acc.tag           = req.tag;
    return acc;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Line of the lowest remaining lane, with every remaining lane on it
  function automatic oc_lsu_line_t oc_lsu_line_of(oc_lane_mask_t remain, oc_lsu_keys_t key);
    oc_lsu_line_t  line;
    oc_lane_mask_t leader;
    leader   = oc_lsu_first_one(remain);
    line.key = '0;
    for (int lane = 0; lane < OC_LANES; lane++) begin
      line.key |= leader[lane] ? key[lane] : '0;
    end
    for (int lane = 0; lane < OC_LANES; lane++) begin
      line.lanes[lane] = remain[lane] && (key[lane] == line.key);
    end
    return line;
  endfunction

  // Highest set bit as a one-hot vector
  function automatic oc_lane_mask_t oc_lsu_last_one(oc_lane_mask_t vec);
    oc_lane_mask_t above;
    above = vec;
    for (int step = 1; step < OC_LANES; step = step * 2) begin
      above = above | (above >> step);
    end
    return vec & ~(above >> 1);
  endfunction

  // ==========================================================================
  // Global atomic sequencer slices
  // ==========================================================================

  localparam int unsigned LSU_ATOM_QUEUE = 2;  // global atomics waiting for the sequencer
  localparam int unsigned LSU_ATOM_SLICES = 8;
  // Lanes of a slice, and line words: a line has as many words as a warp has lanes.
  localparam int unsigned LSU_ATOM_SLICE_LANES = OC_LANES / LSU_ATOM_SLICES;

  // Per-lane part of a global atomic
  typedef struct packed {
    logic [LSU_KEY_W-1:0]  key;
    logic [LSU_WOFS_W-1:0] wofs;
    logic [OC_WORD_W-1:0]  data;
    logic [OC_WORD_W-1:0]  cmp;
  } oc_lsu_atom_lane_t;

  // Instruction part of a global atomic
  typedef struct packed {
    oc_lsu_id_t          id;
    oc_atom_e            atom;
    logic                atom_unsigned;
    logic [OC_LDT_W-1:0] ldt_idx;
    oc_lane_mask_t       mask;
    oc_line_addr_t       base_line;
  } oc_lsu_atom_head_t;

  // ==========================================================================
  // Load return slices
  // ==========================================================================

  localparam int unsigned LSU_RET_SLICES = 4;
  // Lanes of a slice, and words of the line register
  localparam int unsigned LSU_RET_SLICE_LANES = OC_LANES / LSU_RET_SLICES;

  // Sub-core return without its lane data
  typedef struct packed {
    oc_lane_mask_t mask;
    logic          last;
    logic          to_stack;
    oc_wb_tag_t    tag;
  } oc_lsu_ret_head_t;

  // ==========================================================================
  // Coalescer slices
  // ==========================================================================

  localparam int unsigned LSU_CO_SLICES = 4;
  // Lanes of a slice, and shared-memory banks
  localparam int unsigned LSU_CO_SLICE_LANES = OC_LANES / LSU_CO_SLICES;

  // Shared atomic pass pair
  typedef enum logic [1:0] {
    ATOM_READ  = 2'd0,  // next read pass, or abort when the CTA is killed
    ATOM_WAIT  = 2'd1,  // read data on its way back
    ATOM_WRITE = 2'd2   // write pass with the new words
  } oc_lsu_atom_pass_e;

  // ==========================================================================
  // Load-table slices
  // ==========================================================================

  localparam int unsigned LSU_LDT_SLICES = 4;
  localparam int unsigned LSU_LDT_SLICE_ENTRIES = OC_LDT_ENTRIES / LSU_LDT_SLICES;
  localparam int unsigned LSU_LDT_SLICE_W = $clog2(LSU_LDT_SLICE_ENTRIES);
  localparam int unsigned LSU_LDT_LIVE_W = $clog2(OC_LDT_ENTRIES);  // row of the return buffer

  // Kept entries, one per killed-instruction credit of each sub-core, above
  // the entries that live loads use
  localparam int unsigned LSU_LDT_KEPT_SC = LSU_KILL_CREDITS;
  localparam int unsigned LSU_LDT_KEPT_SC_W = $clog2(LSU_LDT_KEPT_SC);
  localparam int unsigned LSU_LDT_KEPT = OC_MAX_SUBCORES * LSU_LDT_KEPT_SC;
  localparam int unsigned LSU_LDT_ALL = OC_LDT_ENTRIES + LSU_LDT_KEPT;

  // First kept entry of a sub-core
  function automatic logic [OC_LDT_W-1:0] oc_lsu_kept_base(oc_sc_t sc);
    return OC_LDT_W'(OC_LDT_ENTRIES) + OC_LDT_W'(sc) * OC_LDT_W'(LSU_LDT_KEPT_SC);
  endfunction

  // Entry of the live part of the table
  function automatic logic oc_lsu_ldt_live(logic [OC_LDT_W-1:0] idx);
    return idx < OC_LDT_W'(OC_LDT_ENTRIES);
  endfunction

endpackage

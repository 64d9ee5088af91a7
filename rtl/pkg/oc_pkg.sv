// ============================================================================
// oc_pkg.sv : shared types, encodings and widths
// ============================================================================

package oc_pkg;

  // ==========================================================================
  // Build and configuration
  // ==========================================================================

  typedef enum logic {
    OC_VARIANT_COMPUTE   = 1'b0,
    OC_VARIANT_INFERENCE = 1'b1
  } oc_variant_e;

`ifdef OC_BUILD_INFERENCE
  localparam oc_variant_e OC_BUILD_VARIANT = OC_VARIANT_INFERENCE;
`else
  localparam oc_variant_e OC_BUILD_VARIANT = OC_VARIANT_COMPUTE;
`endif

  // Maxima; the reduced configuration uses fewer of each
  localparam int unsigned OC_MAX_SUBCORES = 4;
  localparam int unsigned OC_MAX_WARP_SLOTS = 16;
  localparam int unsigned OC_MAX_WARPS = OC_MAX_SUBCORES * OC_MAX_WARP_SLOTS;
  localparam int unsigned OC_CTA_SLOTS = 16;
  localparam int unsigned OC_LANES = 32;
  localparam int unsigned OC_HALF_LANES = 16;

  localparam int unsigned OC_SC_W = 2;
  localparam int unsigned OC_WSLOT_W = 4;
  localparam int unsigned OC_WARP_W = OC_SC_W + OC_WSLOT_W;
  localparam int unsigned OC_CTA_W = 4;
  localparam int unsigned OC_CTA_WARP_W = 5;  // warp index inside a CTA, 0..31
  localparam int unsigned OC_EPOCH_W = 4;
  localparam int unsigned OC_SEQ_W = 8;

  // ==========================================================================
  // Data widths
  // ==========================================================================

  localparam int unsigned OC_WORD_W = 32;
  localparam int unsigned OC_INSTR_W = 64;
  localparam int unsigned OC_PC_W = 16;  // instruction index in the code window
  localparam int unsigned OC_ADDR_W = 48;
  localparam int unsigned OC_LINE_BYTES = 128;
  localparam int unsigned OC_LINE_OFS_W = 7;
  localparam int unsigned OC_LINE_ADDR_W = OC_ADDR_W - OC_LINE_OFS_W;
  localparam int unsigned OC_LINE_W = OC_LINE_BYTES * 8;
  localparam int unsigned OC_LINE_WORDS = OC_LINE_BYTES / 4;

  localparam int unsigned OC_AXI_ADDR_W = 48;
  localparam int unsigned OC_AXI_DATA_W = 256;
  localparam int unsigned OC_AXI_STRB_W = OC_AXI_DATA_W / 8;
  localparam int unsigned OC_AXI_ID_W = 8;
  localparam int unsigned OC_AXI_BEATS = OC_LINE_W / OC_AXI_DATA_W;

  localparam int unsigned OC_APB_ADDR_W = 12;
  localparam int unsigned OC_APB_DATA_W = 32;

  localparam int unsigned OC_AXIS_DATA_W = 64;

  typedef logic [OC_LANES-1:0] oc_lane_mask_t;
  typedef logic [OC_HALF_LANES-1:0] oc_half_mask_t;
  typedef logic [OC_LANES-1:0][OC_WORD_W-1:0] oc_warp_data_t;
  typedef logic [OC_HALF_LANES-1:0][OC_WORD_W-1:0] oc_half_data_t;
  typedef logic [OC_PC_W-1:0] oc_pc_t;
  typedef logic [OC_ADDR_W-1:0] oc_addr_t;
  typedef logic [OC_LINE_ADDR_W-1:0] oc_line_addr_t;
  typedef logic [OC_INSTR_W-1:0] oc_raw_instr_t;
  typedef logic [OC_SC_W-1:0] oc_sc_t;
  typedef logic [OC_WSLOT_W-1:0] oc_wslot_t;
  typedef logic [OC_CTA_W-1:0] oc_cta_t;
  typedef logic [OC_CTA_WARP_W-1:0] oc_cta_warp_t;
  typedef logic [OC_EPOCH_W-1:0] oc_epoch_t;
  typedef logic [OC_SEQ_W-1:0] oc_seq_t;

  // ==========================================================================
  // Register file
  // ==========================================================================

  localparam int unsigned OC_NUM_REGS = 64;
  localparam int unsigned OC_REG_W = 6;
  localparam int unsigned OC_NUM_PREDS = 4;
  localparam int unsigned OC_PRED_W = 2;
  localparam int unsigned OC_RF_BANKS = 4;
  localparam int unsigned OC_RF_BANK_W = 2;
  localparam int unsigned OC_RF_ROWS = 128;
  localparam int unsigned OC_RF_ROW_W = 7;
  localparam int unsigned OC_GRANULE_REGS = 8;
  localparam int unsigned OC_GRANULES = 64;  // per sub-core
  localparam int unsigned OC_GRANULE_W = 6;
  localparam int unsigned OC_WARP_GRANULES = OC_NUM_REGS / OC_GRANULE_REGS;

  typedef logic [OC_REG_W-1:0] oc_reg_t;
  typedef logic [OC_PRED_W-1:0] oc_pred_t;

  // Physical location of one warp register
  typedef struct packed {
    logic [OC_RF_BANK_W-1:0] bank;
    logic [OC_RF_ROW_W-1:0]  row;
  } oc_rf_addr_t;

  typedef logic [OC_WARP_GRANULES-1:0][OC_GRANULE_W-1:0] oc_granule_map_t;

  // Register r of warp slot w: bank (r + w) mod 4, row 2 * map[r / 8] + r[2]
  function automatic oc_rf_addr_t oc_rf_locate(oc_granule_map_t map, oc_wslot_t wslot, oc_reg_t r);
    oc_rf_addr_t loc;
    loc.bank = OC_RF_BANK_W'(r + oc_reg_t'(wslot));
    loc.row  = {map[r[5:3]], r[2]};
    return loc;
  endfunction

  // ==========================================================================
  // Instruction encoding
  // ==========================================================================
  //
  //   [63:56] opcode      [55] guard enable  [54] guard negate  [53:52] guard predicate
  //   [51:48] mod         [47:42] rd         [41:36] ra         [35:32] sub
  //   [31:0]  imm32, or rb [31:26], rc [25:20], imm20 [19:0] in register formats

  typedef enum logic [7:0] {
    OC_OP_NOP   = 8'h00,
    OC_OP_EXIT  = 8'h01,
    OC_OP_BRA   = 8'h02,
    OC_OP_BAR   = 8'h03,
    OC_OP_FENCE = 8'h04,
    OC_OP_MOV   = 8'h08,
    OC_OP_MOVI  = 8'h09,
    OC_OP_S2R   = 8'h0A,
    OC_OP_SEL   = 8'h0B,
    OC_OP_IADD  = 8'h10,
    OC_OP_ISUB  = 8'h11,
    OC_OP_IMUL  = 8'h12,
    OC_OP_IMAD  = 8'h13,
    OC_OP_SHL   = 8'h14,
    OC_OP_SHR   = 8'h15,
    OC_OP_SRA   = 8'h16,
    OC_OP_AND   = 8'h17,
    OC_OP_OR    = 8'h18,
    OC_OP_XOR   = 8'h19,
    OC_OP_IMIN  = 8'h1B,
    OC_OP_IMAX  = 8'h1C,
    OC_OP_ISETP = 8'h1D,
    OC_OP_FADD  = 8'h20,
    OC_OP_FMUL  = 8'h21,
    OC_OP_FFMA  = 8'h22,
    OC_OP_FMIN  = 8'h23,
    OC_OP_FMAX  = 8'h24,
    OC_OP_FSETP = 8'h25,
    OC_OP_F2I   = 8'h26,
    OC_OP_I2F   = 8'h27,
    OC_OP_HADD2 = 8'h30,
    OC_OP_HMUL2 = 8'h31,
    OC_OP_HFMA2 = 8'h32,
    OC_OP_MUFU  = 8'h38,
    OC_OP_DADD  = 8'h40,
    OC_OP_DMUL  = 8'h41,
    OC_OP_DFMA  = 8'h42,
    OC_OP_IDP4A = 8'h48,
    OC_OP_LD    = 8'h50,
    OC_OP_ST    = 8'h51,
    OC_OP_ATOM  = 8'h52
  } oc_opcode_e;

  // Raw field view
  typedef struct packed {
    oc_opcode_e  opcode;
    logic        guard_en;
    logic        guard_neg;
    oc_pred_t    guard_pred;
    logic [3:0]  modifier;
    oc_reg_t     rd;
    oc_reg_t     ra;
    logic [3:0]  sub;
    logic [31:0] imm;
  } oc_instr_fields_t;

  localparam int unsigned OC_IMM20_W = 20;

  // Compare conditions (FSETP, ISETP modifier[2:0]; ISETP modifier[3] unsigned)
  typedef enum logic [2:0] {
    OC_CMP_EQ = 3'd0,
    OC_CMP_NE = 3'd1,
    OC_CMP_LT = 3'd2,
    OC_CMP_LE = 3'd3,
    OC_CMP_GT = 3'd4,
    OC_CMP_GE = 3'd5
  } oc_cmp_e;

  // Special-function selection (MUFU modifier[2:0])
  typedef enum logic [2:0] {
    OC_SFU_RCP  = 3'd0,
    OC_SFU_RSQ  = 3'd1,
    OC_SFU_SQRT = 3'd2,
    OC_SFU_LG2  = 3'd3,
    OC_SFU_EX2  = 3'd4,
    OC_SFU_SIN  = 3'd5,
    OC_SFU_COS  = 3'd6
  } oc_sfu_fn_e;

  // Atomic operation (ATOM modifier[2:0]; modifier[3] unsigned, MIN and MAX only)
  typedef enum logic [2:0] {
    OC_ATOM_ADD  = 3'd0,
    OC_ATOM_MIN  = 3'd1,
    OC_ATOM_MAX  = 3'd2,
    OC_ATOM_AND  = 3'd3,
    OC_ATOM_OR   = 3'd4,
    OC_ATOM_XOR  = 3'd5,
    OC_ATOM_EXCH = 3'd6,
    OC_ATOM_CAS  = 3'd7
  } oc_atom_e;

  // Memory space (LD, ST, ATOM sub field); LOCAL is never encodable
  typedef enum logic [2:0] {
    OC_SPACE_G0     = 3'd0,
    OC_SPACE_G1     = 3'd1,
    OC_SPACE_G2     = 3'd2,
    OC_SPACE_G3     = 3'd3,
    OC_SPACE_SHARED = 3'd4,
    OC_SPACE_LOCAL  = 3'd5
  } oc_space_e;

  // Special registers (S2R imm[7:0])
  typedef enum logic [7:0] {
    OC_SR_TID     = 8'd0,
    OC_SR_LANEID  = 8'd1,
    OC_SR_WARPID  = 8'd2,
    OC_SR_CTAID_X = 8'd3,
    OC_SR_CTAID_Y = 8'd4,
    OC_SR_CTAID_Z = 8'd5,
    OC_SR_NTID    = 8'd6
  } oc_sr_e;

  localparam int unsigned OC_NUM_BARRIERS = 8;
  localparam int unsigned OC_BAR_W = 3;
  localparam int unsigned OC_BAR_COUNT_W = 11;

  // ==========================================================================
  // Fault causes and completion status
  // ==========================================================================

  typedef enum logic [4:0] {
    OC_CAUSE_NONE         = 5'd0,
    OC_CAUSE_ILLEGAL      = 5'd1,
    OC_CAUSE_REG_RANGE    = 5'd2,
    OC_CAUSE_PC_RANGE     = 5'd3,
    OC_CAUSE_ADDR_RANGE   = 5'd4,
    OC_CAUSE_MISALIGNED   = 5'd5,
    OC_CAUSE_PERMISSION   = 5'd6,
    OC_CAUSE_SLVERR       = 5'd7,
    OC_CAUSE_DECERR       = 5'd8,
    OC_CAUSE_BAR_MISMATCH = 5'd9,
    OC_CAUSE_BAR_TIMEOUT  = 5'd10,
    OC_CAUSE_STACK_OVF    = 5'd11,
    OC_CAUSE_KILLED       = 5'd12,
    OC_CAUSE_ATOMIC       = 5'd13,
    OC_CAUSE_REJ_LENGTH   = 5'd16,
    OC_CAUSE_REJ_FIELD    = 5'd17,
    OC_CAUSE_REJ_CAPACITY = 5'd18
  } oc_cause_e;

  typedef enum logic [1:0] {
    OC_DONE_OK       = 2'd0,
    OC_DONE_FAULT    = 2'd1,
    OC_DONE_REJECTED = 2'd2
  } oc_done_status_e;

  // Completion beat on m_axis_done
  typedef struct packed {
    logic [18:0]     reserved;
    oc_cause_e       cause;
    logic [5:0]      reserved_status;
    oc_done_status_e status;
    logic [31:0]     tag;
  } oc_done_t;

  // Error record, read through APB
  typedef struct packed {
    logic [31:0]  tag;
    oc_cta_warp_t warp;
    oc_cause_e    cause;
    logic [31:0]  pc_bytes;
    oc_lane_mask_t lanes;
  } oc_err_record_t;

  // ==========================================================================
  // CTA descriptor
  // ==========================================================================

  localparam int unsigned OC_DESC_BEATS = 14;
  localparam int unsigned OC_NUM_GWIN = 4;
  localparam int unsigned OC_THREADS_W = 11;
  localparam int unsigned OC_NREGS_W = 7;
  localparam int unsigned OC_SMEM_BYTES_W = 17;
  localparam int unsigned OC_CODE_BYTES_W = 20;
  localparam int unsigned OC_WIN_SIZE_W = 32;

  typedef struct packed {
    oc_addr_t                 base;
    logic [OC_WIN_SIZE_W-1:0] size;
    logic                     read;
    logic                     write;
  } oc_window_t;

  // Parsed descriptor as held for a resident CTA
  typedef struct packed {
    logic [31:0]                  tag;
    logic [OC_THREADS_W-1:0]      threads;
    logic [OC_NREGS_W-1:0]        nregs;
    logic [1:0]                   split;
    logic [15:0]                  ctaid_x;
    logic [15:0]                  ctaid_y;
    logic [15:0]                  ctaid_z;
    oc_pc_t                       entry_pc;
    logic [OC_SMEM_BYTES_W-1:0]   smem_bytes;
    logic [15:0]                  stack_bytes;
    oc_addr_t                     code_base;
    logic [OC_CODE_BYTES_W-1:0]   code_bytes;
    oc_window_t [OC_NUM_GWIN-1:0] gwin;
    oc_addr_t                     stack_base;
  } oc_desc_t;

  // Per-CTA state the launch unit broadcasts at admission
  localparam int unsigned OC_SMEM_ROW_W = 12;  // shared-memory row, one row is 128 bytes

  typedef struct packed {
    oc_desc_t                 desc;
    logic [OC_SMEM_ROW_W-1:0] smem_row_base;
    logic [OC_SMEM_ROW_W-1:0] smem_rows;
  } oc_cta_cfg_t;

  // ==========================================================================
  // Decoded instruction (I-buffer entry)
  // ==========================================================================

  typedef enum logic [2:0] {
    OC_CLASS_ALU  = 3'd0,
    OC_CLASS_SFU  = 3'd1,
    OC_CLASS_VAR  = 3'd2,
    OC_CLASS_LSU  = 3'd3,
    OC_CLASS_CTRL = 3'd4
  } oc_class_e;

  localparam int unsigned OC_CU_CLASSES = 4;  // collector classes: ALU, SFU, VAR, LSU
  localparam int unsigned OC_CU_COUNT_W = 3;  // units of one class, counted

  typedef struct packed {
    oc_pc_t      pc;
    oc_opcode_e  opcode;
    oc_class_e   unit_class;
    logic [3:0]  modifier;
    logic [3:0]  sub;
    logic        guard_en;
    logic        guard_neg;
    oc_pred_t    guard_pred;
    oc_reg_t     rd;
    oc_reg_t     ra;
    oc_reg_t     rb;
    oc_reg_t     rc;
    logic        rd_wr;       // writes rd (rd and rd+1 when pair)
    logic        pd_wr;       // writes predicate rd[1:0]
    logic        pair;        // FP64 register pairs for rd, ra, rb, rc
    logic        ra_rd;
    logic        rb_rd;
    logic        rc_rd;
    logic [31:0] imm;         // imm32, or sign-extended imm20 for memory
    oc_cause_e   cause;       // NONE, ILLEGAL, REG_RANGE or PC_RANGE, SLVERR, DECERR (refill)
  } oc_instr_t;

  // Control and class helpers shared by fetch and decode
  function automatic logic oc_is_ctrl(oc_opcode_e op);
    return op inside {OC_OP_EXIT, OC_OP_BRA, OC_OP_BAR, OC_OP_FENCE};
  endfunction

  // ==========================================================================
  // Front end: fetch, decode, issue
  // ==========================================================================

  localparam int unsigned OC_IC_PORTS = 4;
  localparam int unsigned OC_IC_MISS_W = 3;  // refill entries
  localparam int unsigned OC_SECTOR_W = 256;
  localparam int unsigned OC_SB_ENTRIES = 6;
  localparam int unsigned OC_SB_IDX_W = 3;

  // Fetch port to the instruction cache
  typedef struct packed {
    oc_addr_t  addr;   // byte address, 8-byte aligned
    oc_wslot_t wslot;
  } oc_ic_req_t;

  typedef struct packed {
    logic                   hit;
    oc_wslot_t              wslot;
    logic [OC_SECTOR_W-1:0] sector;
  } oc_ic_rsp_t;

  // Refill finished, to every fetch port; wakes the warps waiting on the line
  typedef struct packed {
    oc_line_addr_t line;
    logic          err;
    logic          decerr;
  } oc_ic_fill_t;

  // Fetch to decode, up to two sequential instructions
  typedef struct packed {
    oc_wslot_t           wslot;
    oc_pc_t              pc;
    logic [1:0]          count;
    oc_raw_instr_t [1:0] instr;
    oc_cause_e           cause;  // PC_RANGE, SLVERR, DECERR
  } oc_fetch_bundle_t;

  // Fetch redirect from issue after a control instruction or reconvergence
  typedef struct packed {
    oc_wslot_t wslot;
    oc_pc_t    pc;
  } oc_redirect_t;

  // Warp setup from launch
  typedef struct packed {
    oc_wslot_t             wslot;
    oc_cta_t               cta;
    oc_epoch_t             epoch;
    oc_cta_warp_t          cta_warp;
    oc_pc_t                pc;
    oc_lane_mask_t         live;
    oc_granule_map_t       granules;
    logic [OC_NREGS_W-1:0] nregs;
  } oc_warp_init_t;

  // Issue to the operand collector
  typedef struct packed {
    oc_wslot_t              wslot;
    oc_cta_t                cta;
    oc_epoch_t              epoch;
    oc_seq_t                seq;
    logic [OC_SB_IDX_W-1:0] sb_idx;
    oc_instr_t              instr;
    oc_lane_mask_t          exec_mask;  // active and guard true
    oc_lane_mask_t          psel_mask;  // SEL predicate per lane
    oc_rf_addr_t            rd_loc;
    oc_rf_addr_t            ra_loc;
    oc_rf_addr_t            rb_loc;
    oc_rf_addr_t            rc_loc;
  } oc_issue_t;

  // Barrier arrival to launch and containment
  typedef struct packed {
    oc_cta_t                   cta;
    oc_sc_t                    sc;
    oc_wslot_t                 wslot;
    logic [OC_BAR_W-1:0]       bar_id;
    logic [OC_BAR_COUNT_W-1:0] count;
    logic [5:0]                threads;  // active threads arriving, 1..32
    oc_pc_t                    pc;
    oc_lane_mask_t             lanes;
  } oc_bar_arrive_t;

  // ==========================================================================
  // Execution units
  // ==========================================================================

  localparam int unsigned OC_ALU_LATENCY = 4;
  localparam int unsigned OC_RELEASE_PORTS = 4;  // ALU, SFU, variant, load return

  // Result tag that travels with every operation to write-back
  typedef struct packed {
    oc_wslot_t              wslot;
    oc_epoch_t              epoch;
    logic [OC_SB_IDX_W-1:0] sb_idx;
    oc_rf_addr_t            rd_loc;
    oc_rf_addr_t            rd_hi_loc;  // rd+1 for pairs
    oc_pred_t               pd;
    logic                   rd_wr;
    logic                   pd_wr;
  } oc_wb_tag_t;

  // Lane operation select, decoded from the opcode before dispatch
  typedef struct packed {
    logic fp32;
    logic fp16;
    logic int32;
    logic misc;
    logic b_one;       // FADD, HADD2: a * 1 + b
    logic c_from_b;
    logic c_neg_zero;  // FMUL, HMUL2: a * b + (-0)
  } oc_alu_sel_t;

  function automatic oc_alu_sel_t oc_alu_decode(oc_opcode_e op);
    oc_alu_sel_t sel;
    sel = '0;
    case (op)
      OC_OP_FADD: begin
        sel.fp32     = 1'b1;
        sel.b_one    = 1'b1;
        sel.c_from_b = 1'b1;
      end
      OC_OP_HADD2: begin
        sel.fp16     = 1'b1;
        sel.b_one    = 1'b1;
        sel.c_from_b = 1'b1;
      end
      OC_OP_FMUL: begin
        sel.fp32       = 1'b1;
        sel.c_neg_zero = 1'b1;
      end
      OC_OP_HMUL2: begin
        sel.fp16       = 1'b1;
        sel.c_neg_zero = 1'b1;
      end
      OC_OP_FFMA: sel.fp32 = 1'b1;
      OC_OP_HFMA2: sel.fp16 = 1'b1;
      OC_OP_FMIN, OC_OP_FMAX, OC_OP_FSETP, OC_OP_F2I, OC_OP_I2F: sel.misc = 1'b1;
      default: sel.int32 = 1'b1;
    endcase
    return sel;
  endfunction

  // Half warp into the FP32/INT32 lanes
  typedef struct packed {
    oc_opcode_e                      opcode;
    logic [3:0]                      modifier;
    logic [31:0]                     imm;
    logic                            half;      // 0: lanes 0-15, 1: lanes 16-31
    logic                            last;
    oc_half_mask_t                   mask;
    oc_half_mask_t                   psel;
    oc_alu_sel_t [OC_HALF_LANES-1:0] sel;       // one copy per lane
    oc_half_data_t                   a;
    oc_half_data_t                   b;
    oc_half_data_t                   c;
    oc_wb_tag_t                      tag;
  } oc_alu_req_t;

  typedef struct packed {
    logic          half;
    logic          last;
    oc_half_mask_t mask;
    oc_half_data_t data;
    oc_half_mask_t pred;
    oc_wb_tag_t    tag;
  } oc_alu_rsp_t;

  // SFU: 4 lanes a chunk, 8 chunks a warp
  localparam int unsigned OC_SFU_LANES = 4;

  typedef struct packed {
    oc_sfu_fn_e                             fn;
    logic [2:0]                             chunk;
    logic                                   last;
    logic [OC_SFU_LANES-1:0]                mask;
    logic [OC_SFU_LANES-1:0][OC_WORD_W-1:0] a;
    oc_wb_tag_t                             tag;
  } oc_sfu_req_t;

  typedef struct packed {
    logic [2:0]                             chunk;
    logic                                   last;
    logic [OC_SFU_LANES-1:0]                mask;
    logic [OC_SFU_LANES-1:0][OC_WORD_W-1:0] data;
    oc_wb_tag_t                             tag;
  } oc_sfu_rsp_t;

  // Variant unit: 16 word slots a chunk; FP64 uses slot pairs {2i+1, 2i}
  // for 4 lanes and 8 chunks, INT8 dot product uses 16 lanes and 2 chunks
  localparam int unsigned OC_VAR_SLOTS = 16;

  typedef struct packed {
    oc_opcode_e                             opcode;
    logic [3:0]                             modifier;
    logic [2:0]                             chunk;
    logic                                   last;
    logic [OC_VAR_SLOTS-1:0]                mask;
    logic [OC_VAR_SLOTS-1:0][OC_WORD_W-1:0] a;
    logic [OC_VAR_SLOTS-1:0][OC_WORD_W-1:0] b;
    logic [OC_VAR_SLOTS-1:0][OC_WORD_W-1:0] c;
    oc_wb_tag_t                             tag;
  } oc_var_req_t;

  typedef struct packed {
    logic [2:0]                             chunk;
    logic                                   last;
    logic [OC_VAR_SLOTS-1:0]                mask;
    logic [OC_VAR_SLOTS-1:0][OC_WORD_W-1:0] data;
    oc_wb_tag_t                             tag;
  } oc_var_rsp_t;

  // Operand reads complete, to the scoreboard
  typedef struct packed {oc_wslot_t wslot;} oc_reads_done_t;

  // Write-back release of a scoreboard entry
  typedef struct packed {
    oc_wslot_t              wslot;
    oc_epoch_t              epoch;
    logic [OC_SB_IDX_W-1:0] sb_idx;
  } oc_sb_release_t;

  // Predicate write
  typedef struct packed {
    oc_wslot_t     wslot;
    oc_epoch_t     epoch;
    oc_pred_t      pd;
    oc_lane_mask_t mask;
    oc_lane_mask_t value;
  } oc_pred_wr_t;

  // Register-file zeroing row from launch
  typedef struct packed {oc_rf_addr_t loc;} oc_rf_zero_t;

  // ==========================================================================
  // Load-store unit
  // ==========================================================================

  typedef enum logic [2:0] {
    OC_MEM_LOAD  = 3'd0,
    OC_MEM_STORE = 3'd1,
    OC_MEM_ATOM  = 3'd2,
    OC_MEM_SPILL = 3'd3,
    OC_MEM_FILL  = 3'd4
  } oc_mem_op_e;

  // One warp memory instruction from a sub-core
  typedef struct packed {
    oc_mem_op_e    op;
    oc_space_e     space;
    oc_atom_e      atom;
    logic          atom_unsigned;
    oc_cta_t       cta;
    oc_wslot_t     wslot;
    oc_epoch_t     epoch;
    oc_seq_t       seq;
    oc_pc_t        pc;
    oc_lane_mask_t mask;
    logic [31:0]   offset;         // sign-extended immediate
    oc_warp_data_t addr;           // ra per lane
    oc_warp_data_t data;           // rb per lane
    oc_warp_data_t cmp;            // rc per lane, compare-and-swap
    oc_wb_tag_t    tag;
  } oc_lsu_req_t;

  // Load data to a sub-core write-back, one line or pass at a time
  typedef struct packed {
    oc_lane_mask_t mask;
    oc_warp_data_t data;
    logic          last;      // last return of the instruction: release scoreboard
    logic          to_stack;  // SIMT stack fill data
    oc_wb_tag_t    tag;
  } oc_ld_rsp_t;

  // Per-warp memory events to a sub-core scoreboard
  typedef struct packed {
    logic      entered;     // instruction entered the L1 and shared pipeline (or faulted)
    logic      load_done;   // load or atomic fully returned (or faulted)
    logic      store_done;  // every write response of the store returned (or faulted)
    oc_wslot_t wslot;
  } oc_mem_event_t;

  // ==========================================================================
  // L1 and shared-memory pipeline
  // ==========================================================================

  localparam int unsigned OC_SMEM_BANKS = 32;
  localparam int unsigned OC_ARRAY_ROW_W = 10;  // rows per bank, full configuration 1024
  localparam int unsigned OC_MSHRS = 64;
  localparam int unsigned OC_MSHR_W = 6;
  localparam int unsigned OC_LDT_ENTRIES = 64;  // load-table entries of live loads, one per miss
  localparam int unsigned OC_LDT_W = 7;  // kept entries of killed CTAs from OC_LDT_ENTRIES up

  typedef enum logic [2:0] {
    OC_L1_LOAD       = 3'd0,  // global line load
    OC_L1_STORE      = 3'd1,  // global line store with byte enables
    OC_L1_ATOM_READ  = 3'd2,  // exclusive line read of a global atomic
    OC_L1_SMEM_READ  = 3'd3,  // shared-memory pass read
    OC_L1_SMEM_WRITE = 3'd4,  // shared-memory pass write
    OC_L1_ATOM_WRITE = 3'd5   // exclusive line write of a global atomic
  } oc_l1_kind_e;

  // In-order request from the load-store unit
  typedef struct packed {
    oc_l1_kind_e                                  kind;
    oc_cta_t                                      cta;
    oc_sc_t                                       sc;        // issuing warp and its sequence,
    oc_wslot_t                                    wslot;     // for the kill rule of a parked or
    oc_seq_t                                      seq;       // kept request
    oc_line_addr_t                                line;      // global kinds
    logic [OC_LDT_W-1:0]                          ldt_idx;   // load target
    oc_lane_mask_t                                lanes;     // lanes served from this line or pass
    logic [OC_LINE_BYTES-1:0]                     byte_en;   // store
    logic [OC_SMEM_BANKS-1:0]                     bank_en;   // shared pass
    logic [OC_SMEM_BANKS-1:0][OC_ARRAY_ROW_W-1:0] bank_row;  // shared pass
    logic [OC_LINE_W-1:0]                         data;      // store line, or per-bank write words
  } oc_l1_req_t;

  // Line or pass data back to the load-store unit
  typedef struct packed {
    logic [OC_LDT_W-1:0]  ldt_idx;
    oc_lane_mask_t        lanes;
    logic                 smem;     // shared pass read
    logic                 err;
    logic                 decerr;
    logic                 exokay;   // exclusive read answered EXOKAY
    logic [OC_LINE_W-1:0] data;     // line words or per-bank read words
  } oc_l1_rsp_t;

  // Write response, in order of the stores
  typedef struct packed {
    logic err;
    logic decerr;
    logic exokay;  // exclusive write answered EXOKAY
  } oc_l1_wr_rsp_t;

  // Instruction-cache refill through the L1's AXI master
  typedef struct packed {
    logic [OC_IC_MISS_W-1:0] entry;
    oc_line_addr_t           line;
  } oc_ic_refill_req_t;

  typedef struct packed {
    logic [OC_IC_MISS_W-1:0]  entry;
    logic [OC_AXI_DATA_W-1:0] data;
    logic [1:0]               resp;
    logic                     last;
  } oc_ic_refill_beat_t;

  // ==========================================================================
  // Containment
  // ==========================================================================

  // Fault report from any detector
  typedef struct packed {
    oc_cta_t       cta;
    oc_sc_t        sc;
    oc_wslot_t     wslot;
    oc_seq_t       seq;
    oc_pc_t        pc;
    oc_cause_e     cause;
    oc_lane_mask_t lanes;
  } oc_fault_t;

  // Record of a killed CTA. Until the drain ends, a fault of the recorded warp
  // that is older than seq replaces the record (by_seq), or any fault of that
  // warp does when the record came from outside its instruction stream
  // (by_any).
  typedef struct packed {
    logic [OC_WARP_W-1:0] warp;
    oc_seq_t              seq;
    logic                 by_seq;
    logic                 by_any;
  } oc_rec_t;

  // A killed CTA's instruction that is kept: its own fault could still
  // replace the record, so it runs on with its write-back suppressed.
  function automatic logic oc_rec_kept(oc_rec_t rec, oc_sc_t sc, oc_wslot_t wslot, oc_seq_t seq);
    oc_seq_t distance;
    distance = rec.seq - seq;
    if ({sc, wslot} != rec.warp) return 1'b0;
    return rec.by_any || (rec.by_seq && (distance != '0) && !distance[OC_SEQ_W-1]);
  endfunction

  // AXI IDs. Reads of MSHR n use ID n, instruction refills set the top bit.
  localparam logic [OC_AXI_ID_W-1:0] OC_AXI_ID_WRITE = '0;
  localparam logic [OC_AXI_ID_W-1:0] OC_AXI_ID_EXCL = OC_AXI_ID_W'(OC_MSHRS);
  localparam logic [OC_AXI_ID_W-1:0] OC_AXI_ID_PROBE = OC_AXI_ID_W'(OC_MSHRS + 1);

  // AXI response codes
  localparam logic [1:0] OC_AXI_OKAY = 2'b00;
  localparam logic [1:0] OC_AXI_EXOKAY = 2'b01;
  localparam logic [1:0] OC_AXI_SLVERR = 2'b10;
  localparam logic [1:0] OC_AXI_DECERR = 2'b11;

  // ==========================================================================
  // APB register map (byte offsets)
  // ==========================================================================

  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_ID = 12'h000;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_CONFIG = 12'h004;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_CTRL = 12'h008;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_STATUS = 12'h00C;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_IRQ_STATUS = 12'h010;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_IRQ_ENABLE = 12'h014;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_STARVE_BOUND = 12'h018;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_BAR_WATCHDOG = 12'h01C;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_ATOM_RETRY = 12'h020;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_KILL_TAG = 12'h024;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_VERSION = 12'h028;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_ERR_COUNT = 12'h040;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_ERR_TAG = 12'h044;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_ERR_INFO = 12'h048;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_ERR_PC = 12'h04C;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_ERR_LANES = 12'h050;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_ERR_POP = 12'h054;
  localparam logic [OC_APB_ADDR_W-1:0] OC_REG_CNT_BASE = 12'h080;

  localparam logic [31:0] OC_ID_VALUE = 32'h4F43_534D;  // "OCSM"
  localparam logic [15:0] OC_VERSION_MAJOR = 16'd1;
  localparam logic [15:0] OC_VERSION_MINOR = 16'd0;
  localparam logic [31:0] OC_VERSION_VALUE = {OC_VERSION_MAJOR, OC_VERSION_MINOR};
  localparam logic [15:0] OC_STARVE_BOUND_RESET = 16'd64;
  localparam logic [31:0] OC_BAR_WATCHDOG_RESET = 32'd1_000_000;
  localparam logic [7:0] OC_ATOM_RETRY_RESET = 8'd16;

  // Performance counters, 64 bits each as low and high words from OC_REG_CNT_BASE
  typedef enum logic [2:0] {
    OC_CNT_CYCLES    = 3'd0,
    OC_CNT_ISSUED    = 3'd1,
    OC_CNT_FP32_BUSY = 3'd2,
    OC_CNT_L1_HIT    = 3'd3,
    OC_CNT_L1_MISS   = 3'd4,
    OC_CNT_SMEM_PASS = 3'd5
  } oc_counter_e;

  localparam int unsigned OC_NUM_COUNTERS = 6;

endpackage

// ============================================================================
// oc_l1_access.sv : L1 array access (m3) and response (m4) registers
// ============================================================================

module oc_l1_access
  import oc_pkg::*;
  import oc_l1_pkg::*;
#(
    parameter  int unsigned SET_W    = 8,
    localparam int unsigned SET_LO_W = SET_W - 2,
    localparam int unsigned ROW_W    = SET_W + 2
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic          [              1:0]                     lc_l1_split_l,
    // ---- request leaving m2 ----
    input  logic                                                  ctl_acc_go_m2,
    input  oc_l1_access_e                                         lk_acc_access_m2,
    input  logic          [        SET_W-1:0]                     port_acc_set_m2,
    input  logic          [              1:0]                     lk_acc_hit_way_m2,
    input  logic          [     OC_LDT_W-1:0]                     port_acc_ldt_m2,
    input  oc_cta_t                                               port_acc_cta_m2,
    input  oc_lane_mask_t                                         port_acc_lanes_m2,
    input  logic          [OC_LINE_BYTES-1:0]                     port_acc_byte_en_m2,
    input  logic          [OC_SMEM_BANKS-1:0]                     port_acc_bank_en_m2,
    // Row bits above the array's own are never set.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [OC_SMEM_BANKS-1:0][OC_ARRAY_ROW_W-1:0] port_acc_bank_row_m2,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [    OC_LINE_W-1:0]                     port_acc_data_m2,
    // ---- m3 at the banks ----
    output logic                                                  acc_l1_valid_m3,
    output logic                                                  acc_l1_go_m3,
    output logic                                                  acc_bank_array_m3,
    output logic                                                  acc_bank_rsp_m3,
    output logic                                                  acc_bank_write_m3,
    output logic          [OC_SMEM_BANKS-1:0]                     acc_bank_banks_m3,
    output logic          [OC_SMEM_BANKS-1:0][         ROW_W-1:0] acc_bank_rows_m3,
    output logic          [    OC_LINE_W-1:0]                     acc_bank_data_m3,
    input  logic                                                  bank_acc_gnt_m3,
    input  logic                                                  rsp_acc_credit_m3,
    output logic                                                  acc_rsp_valid_m3,
    output oc_cta_t                                               acc_rsp_cta_m3,
    // ---- m4 ----
    input  logic          [OC_SMEM_BANKS-1:0][     OC_WORD_W-1:0] bank_acc_rdata_m4,
    output logic                                                  acc_rsp_valid_m4,
    output oc_cta_t                                               acc_rsp_cta_m4,
    output oc_l1_rsp_t                                            acc_rsp_m4,
    // ---- fill and serve rows ----
    input  logic          [        SET_W-1:0]                     mshr_acc_fill_set_a,
    input  logic          [              1:0]                     mshr_acc_fill_way_a,
    input  logic          [        SET_W-1:0]                     sv_acc_set_m,
    input  logic          [              1:0]                     sv_acc_way_m,
    output logic          [        ROW_W-1:0]                     acc_bank_fill_row_a,
    output logic          [        ROW_W-1:0]                     acc_bank_sv_row_m,
    output logic                                                  acc_l1_busy_m
);

  function automatic logic [ROW_W-1:0] row_of(logic [SET_W-1:0] set, logic [1:0] way,
                                              logic [1:0] split);
    return {split + set[SET_W-1-:2], set[SET_LO_W-1:0], way};
  endfunction

  logic                                         m3_valid_q;
  oc_l1_access_e                                m3_access_q;
  logic          [OC_SMEM_BANKS-1:0][ROW_W-1:0] m3_rows_q;
  logic          [OC_SMEM_BANKS-1:0]            m3_banks_q;
  logic          [    OC_LINE_W-1:0]            m3_data_q;
  logic          [     OC_LDT_W-1:0]            m3_ldt_q;
  oc_cta_t                                      m3_cta_q;
  oc_lane_mask_t                                m3_lanes_q;
  logic                                         m3_array;
  logic                                         m3_rsp;
  logic                                         m3_go;
  logic                                         m4_valid_q;
  logic                                         m4_array_q;
  logic          [     OC_LDT_W-1:0]            m4_ldt_q;
  oc_cta_t                                      m4_cta_q;
  oc_lane_mask_t                                m4_lanes_q;
  logic                                         m4_smem_q;
  logic                                         m4_err_q;

  // ==========================================================================
  // m3: array access
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m3_valid_q  <= 1'b0;
      m3_access_q <= ACC_NONE;
    end else if (!m3_valid_q || m3_go) begin
      m3_valid_q  <= ctl_acc_go_m2 && (lk_acc_access_m2 != ACC_NONE);
      m3_access_q <= lk_acc_access_m2;
    end
  end

  // Access fields are read only while m3_valid_q is set.
  always_ff @(posedge clk) begin
    if ((!m3_valid_q || m3_go) && ctl_acc_go_m2) begin
      m3_data_q  <= port_acc_data_m2;
      m3_ldt_q   <= port_acc_ldt_m2;
      m3_cta_q   <= port_acc_cta_m2;
      m3_lanes_q <= port_acc_lanes_m2;
      if (lk_acc_access_m2 == ACC_SMEM_READ || lk_acc_access_m2 == ACC_SMEM_WRITE) begin
        m3_banks_q <= port_acc_bank_en_m2;
        for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
          m3_rows_q[bank] <= port_acc_bank_row_m2[bank][ROW_W-1:0];
        end
      end else begin
        for (int bank = 0; bank < OC_SMEM_BANKS; bank++) begin
          m3_banks_q[bank] <= (lk_acc_access_m2 == ACC_L1_READ)
                           || (|port_acc_byte_en_m2[bank*4+:4]);
          m3_rows_q[bank] <= row_of(port_acc_set_m2, lk_acc_hit_way_m2, lc_l1_split_l);
        end
      end
    end
  end

  assign m3_array            = !(m3_access_q inside {ACC_ERROR, ACC_DROP});
  assign m3_rsp              = m3_access_q inside {ACC_L1_READ, ACC_SMEM_READ, ACC_ERROR, ACC_DROP};
  assign m3_go               = m3_valid_q && (m3_array ? bank_acc_gnt_m3 : rsp_acc_credit_m3);

  assign acc_l1_valid_m3     = m3_valid_q;
  assign acc_l1_go_m3        = m3_go;
  assign acc_bank_array_m3   = m3_array;
  assign acc_bank_rsp_m3     = m3_rsp;
  assign acc_bank_write_m3   = (m3_access_q == ACC_L1_WRITE) || (m3_access_q == ACC_SMEM_WRITE);
  assign acc_bank_banks_m3   = m3_banks_q;
  assign acc_bank_rows_m3    = m3_rows_q;
  assign acc_bank_data_m3    = m3_data_q;
  assign acc_rsp_valid_m3    = m3_valid_q && m3_rsp;
  assign acc_rsp_cta_m3      = m3_cta_q;

  // ---- fill and serve rows ----
  assign acc_bank_fill_row_a = row_of(mshr_acc_fill_set_a, mshr_acc_fill_way_a, lc_l1_split_l);
  assign acc_bank_sv_row_m   = row_of(sv_acc_set_m, sv_acc_way_m, lc_l1_split_l);

  // ==========================================================================
  // m4: responses
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m4_valid_q <= 1'b0;
      m4_array_q <= 1'b0;
      m4_smem_q  <= 1'b0;
      m4_err_q   <= 1'b0;
      m4_ldt_q   <= '0;
      m4_cta_q   <= '0;
      m4_lanes_q <= '0;
    end else begin
      m4_valid_q <= m3_go && m3_rsp;
      if (m3_go && m3_rsp) begin
        m4_array_q <= m3_array;
        m4_smem_q  <= (m3_access_q == ACC_SMEM_READ);
        m4_err_q   <= (m3_access_q == ACC_ERROR);
        m4_ldt_q   <= m3_ldt_q;
        m4_cta_q   <= m3_cta_q;
        m4_lanes_q <= m3_lanes_q;
      end
    end
  end

  assign acc_rsp_valid_m4   = m4_valid_q;
  assign acc_rsp_cta_m4     = m4_cta_q;
  assign acc_rsp_m4.ldt_idx = m4_ldt_q;
  assign acc_rsp_m4.lanes   = m4_lanes_q;
  assign acc_rsp_m4.smem    = m4_smem_q;
  assign acc_rsp_m4.err     = m4_err_q;
  assign acc_rsp_m4.decerr  = 1'b0;
  assign acc_rsp_m4.exokay  = 1'b0;
  assign acc_rsp_m4.data    = m4_array_q ? OC_LINE_W'(bank_acc_rdata_m4) : '0;
  assign acc_l1_busy_m      = m3_valid_q || m4_valid_q;

endmodule

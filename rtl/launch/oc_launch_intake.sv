// ============================================================================
// oc_launch_intake.sv : descriptor intake, field and capacity checks
// ============================================================================

module oc_launch_intake
  import oc_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4,
    parameter int unsigned WARP_SLOTS   = 16,
    parameter int unsigned ARRAY_KB     = 128
) (
    input logic clk,
    input logic rst_n,

    // descriptor stream
    input  logic                      s_axis_cta_tvalid,
    output logic                      s_axis_cta_tready,
    input  logic [OC_AXIS_DATA_W-1:0] s_axis_cta_tdata,
    input  logic                      s_axis_cta_tlast,

    // parsed descriptor to admission
    output logic                             in_al_desc_valid_l,
    output oc_desc_t                         in_al_desc_l,
    output logic     [             3:0]      in_al_granules_l,
    output logic     [             7:0]      in_al_smem_granules_l,
    output logic     [NUM_SUBCORES-1:0][5:0] in_al_sc_warps_l,
    output logic     [NUM_SUBCORES-1:0][8:0] in_al_sc_granules_l,
    input  logic                             al_in_desc_take_l,

    // rejection to the completion queue
    output logic             in_dn_rej_valid_l,
    output logic      [31:0] in_dn_rej_tag_l,
    output oc_cause_e        in_dn_rej_cause_l,
    input  logic             dn_in_rej_ack_l
);

  localparam int unsigned SC_SHIFT = $clog2(NUM_SUBCORES);
  localparam int unsigned QUARTER_BYTES = ARRAY_KB * 1024 / 4;
  localparam int unsigned MAX_THREADS = 1024;
  localparam int unsigned SM_THREADS = NUM_SUBCORES * WARP_SLOTS * OC_LANES;
  localparam int unsigned MAX_CODE_BYTES = 524280;
  localparam int unsigned LAST_BEAT = OC_DESC_BEATS - 1;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned WIN_FIRST_BEAT = 5;

  typedef enum logic [2:0] {
    IN_RECV   = 3'd0,
    IN_CHECK1 = 3'd1,
    IN_CHECK2 = 3'd2,
    IN_HOLD   = 3'd3,
    IN_REJECT = 3'd4
  } in_state_e;

  logic                                port_open_q;
  in_state_e                           state_q;
  logic      [        BEAT_W-1:0]      beat_q;
  logic                                len_bad_q;
  logic                                field_bad_q;
  oc_desc_t                            desc_q;
  logic                                beat_en_l;
  logic      [OC_AXIS_DATA_W-1:0]      data;
  logic                                beat_field_bad;
  logic                                beat_len_bad;
  logic      [               1:0]      win_idx;

  // first check stage
  logic      [   OC_NUM_GWIN-1:0]      win_over_c1;
  logic                                pc_bad_c1;
  logic                                thread_cap_c1;
  logic                                smem_cap_c1;
  logic      [               3:0]      granules_q;
  logic      [               7:0]      smem_granules_q;
  logic      [  NUM_SUBCORES-1:0][5:0] sc_warps_q;
  logic      [  NUM_SUBCORES-1:0][8:0] sc_granules_q;
  logic      [               5:0]      warps_c1;
  logic      [               3:0]      granules_c1;
  logic      [  NUM_SUBCORES-1:0][5:0] sc_warps_c1;
  logic                                field_bad_c2;
  logic                                cap_bad_c2;
  logic                                check1_field_q;
  logic                                check1_cap_q;
  oc_cause_e                           cause_q;

  assign data              = s_axis_cta_tdata;
  assign beat_en_l         = s_axis_cta_tvalid && s_axis_cta_tready;
  assign win_idx           = 2'((beat_q - BEAT_W'(WIN_FIRST_BEAT)) >> 1);

  // ---- port opens the cycle after reset ----
  // A flop rather than the reset net gates tready, so the reset reaches flop
  // reset pins only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_open_q <= 1'b0;
    else port_open_q <= 1'b1;
  end

  assign s_axis_cta_tready = port_open_q && (state_q == IN_RECV);

  // ---- per-beat field checks ----
  always_comb begin
    beat_field_bad = 1'b0;
    case (beat_q)
      4'd0: begin
        beat_field_bad = (data[63:52] != '0) || (data[42:32] == '0)
            || (data[42:32] > 11'(MAX_THREADS)) || (data[49:43] == '0)
            || (data[49:43] > 7'(OC_NUM_REGS)) || (data[51:50] == '0);
      end
      4'd2: begin
        beat_field_bad = (data[31:17] != '0) || (data[63:48] != '0) || (data[36:32] != '0);
      end
      4'd3, 4'd13: begin
        beat_field_bad = (data[63:48] != '0) || (data[6:0] != '0);
      end
      4'd4: begin
        beat_field_bad = (data[63:20] != '0) || (data[2:0] != '0) || (data[19:3] == '0)
            || (data[19:0] > 20'(MAX_CODE_BYTES));
      end
      4'd5, 4'd7, 4'd9, 4'd11: begin
        beat_field_bad = (data[63:50] != '0) || (data[6:0] != '0);
      end
      4'd6, 4'd8, 4'd10, 4'd12: begin
        beat_field_bad = (data[63:32] != '0);
      end
      default: beat_field_bad = 1'b0;
    endcase
  end

  assign beat_len_bad = (beat_q >= BEAT_W'(OC_DESC_BEATS))
      || (s_axis_cta_tlast != (beat_q == BEAT_W'(LAST_BEAT)));

  // ---- descriptor fields ----
  // Fields are reset because the checks read every field even when a short
  // descriptor never wrote some of them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= '0;
    end else if (beat_en_l) begin
      case (beat_q)
        4'd0: begin
          desc_q.tag     <= data[31:0];
          desc_q.threads <= data[42:32];
          desc_q.nregs   <= data[49:43];
          desc_q.split   <= data[51:50];
        end
        4'd1: begin
          desc_q.ctaid_x  <= data[15:0];
          desc_q.ctaid_y  <= data[31:16];
          desc_q.ctaid_z  <= data[47:32];
          desc_q.entry_pc <= data[63:48];
        end
        4'd2: begin
          desc_q.smem_bytes  <= data[16:0];
          desc_q.stack_bytes <= data[47:32];
        end
        4'd3: desc_q.code_base <= data[47:0];
        4'd4: desc_q.code_bytes <= data[19:0];
        4'd5, 4'd7, 4'd9, 4'd11: begin
          desc_q.gwin[win_idx].base  <= data[47:0];
          desc_q.gwin[win_idx].read  <= data[48];
          desc_q.gwin[win_idx].write <= data[49];
        end
        4'd6, 4'd8, 4'd10, 4'd12: desc_q.gwin[win_idx].size <= data[31:0];
        4'd13: desc_q.stack_base <= data[47:0];
        default: ;
      endcase
    end
  end

  // ---- beat count and sticky errors ----
  // Beat 0 restarts the sticky flags, so the last beat's check is included.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q      <= '0;
      len_bad_q   <= 1'b0;
      field_bad_q <= 1'b0;
    end else if (beat_en_l) begin
      if (s_axis_cta_tlast) beat_q <= '0;
      else if (beat_q < BEAT_W'(OC_DESC_BEATS)) beat_q <= beat_q + 1'b1;
      len_bad_q   <= ((beat_q != '0) && len_bad_q) || beat_len_bad;
      field_bad_q <= ((beat_q != '0) && field_bad_q) || beat_field_bad;
    end
  end

  // ---- first check stage: cross-field checks and demand ----
  always_comb begin
    for (int g = 0; g < OC_NUM_GWIN; g++) begin
      logic [OC_ADDR_W:0] win_end;
      win_end        = {1'b0, desc_q.gwin[g].base} + (OC_ADDR_W + 1)'(desc_q.gwin[g].size);
      win_over_c1[g] = win_end[OC_ADDR_W] && (win_end[OC_ADDR_W-1:0] != '0);
    end
    pc_bad_c1 = {1'b0, desc_q.entry_pc} >= desc_q.code_bytes[OC_CODE_BYTES_W-1:3];
    thread_cap_c1 = desc_q.threads > OC_THREADS_W'(SM_THREADS > MAX_THREADS ? MAX_THREADS :
                                                   SM_THREADS);
    case (desc_q.split)
      2'd1:    smem_cap_c1 = desc_q.smem_bytes > OC_SMEM_BYTES_W'(QUARTER_BYTES);
      2'd2:    smem_cap_c1 = desc_q.smem_bytes > OC_SMEM_BYTES_W'(2 * QUARTER_BYTES);
      default: smem_cap_c1 = desc_q.smem_bytes > OC_SMEM_BYTES_W'(3 * QUARTER_BYTES);
    endcase
  end

  always_comb begin
    warps_c1    = 6'((12'(desc_q.threads) + 12'(OC_LANES - 1)) >> 5);
    granules_c1 = 4'((8'(desc_q.nregs) + 8'(OC_GRANULE_REGS - 1)) >> 3);
    for (int s = 0; s < NUM_SUBCORES; s++) begin
      sc_warps_c1[s] = 6'((7'(warps_c1) + 7'(NUM_SUBCORES - 1 - s)) >> SC_SHIFT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granules_q      <= '0;
      smem_granules_q <= '0;
      sc_warps_q      <= '0;
      sc_granules_q   <= '0;
      check1_field_q  <= 1'b0;
      check1_cap_q    <= 1'b0;
    end else if (state_q == IN_CHECK1) begin
      granules_q      <= granules_c1;
      smem_granules_q <= 8'((18'(desc_q.smem_bytes) + 18'd1023) >> 10);
      sc_warps_q      <= sc_warps_c1;
      for (int s = 0; s < NUM_SUBCORES; s++) begin
        sc_granules_q[s] <= 9'(sc_warps_c1[s]) * 9'(granules_c1);
      end
      check1_field_q <= (win_over_c1 != '0) || pc_bad_c1;
      check1_cap_q   <= thread_cap_c1 || smem_cap_c1;
    end
  end

  // ---- second check stage: register capacity and cause ----
  always_comb begin
    cap_bad_c2 = check1_cap_q;
    for (int s = 0; s < NUM_SUBCORES; s++) begin
      cap_bad_c2 = cap_bad_c2 || (sc_granules_q[s] > 9'(OC_GRANULES))
          || (sc_warps_q[s] > 6'(WARP_SLOTS));
    end
    field_bad_c2 = field_bad_q || check1_field_q;
  end

  // ---- state ----
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= IN_RECV;
      cause_q <= OC_CAUSE_NONE;
    end else begin
      case (state_q)
        IN_RECV: begin
          if (beat_en_l && s_axis_cta_tlast) begin
            if (len_bad_q || beat_len_bad) begin
              state_q <= IN_REJECT;
              cause_q <= OC_CAUSE_REJ_LENGTH;
            end else begin
              state_q <= IN_CHECK1;
            end
          end
        end
        IN_CHECK1: state_q <= IN_CHECK2;
        IN_CHECK2: begin
          if (field_bad_c2) begin
            state_q <= IN_REJECT;
            cause_q <= OC_CAUSE_REJ_FIELD;
          end else if (cap_bad_c2) begin
            state_q <= IN_REJECT;
            cause_q <= OC_CAUSE_REJ_CAPACITY;
          end else begin
            state_q <= IN_HOLD;
          end
        end
        IN_HOLD:   if (al_in_desc_take_l) state_q <= IN_RECV;
        IN_REJECT: if (dn_in_rej_ack_l) state_q <= IN_RECV;
        default:   state_q <= IN_RECV;
      endcase
    end
  end

  // ---- outputs ----
  assign in_al_desc_valid_l    = (state_q == IN_HOLD);
  assign in_al_desc_l          = desc_q;
  assign in_al_granules_l      = granules_q;
  assign in_al_smem_granules_l = smem_granules_q;
  assign in_al_sc_warps_l      = sc_warps_q;
  assign in_al_sc_granules_l   = sc_granules_q;
  assign in_dn_rej_valid_l     = (state_q == IN_REJECT);
  assign in_dn_rej_tag_l       = desc_q.tag;
  assign in_dn_rej_cause_l     = cause_q;

endmodule

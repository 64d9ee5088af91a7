// ============================================================================
// oc_variant_fp64_ctrl.sv : FP64 operand swap, request register and lane inputs
// ============================================================================

module oc_variant_fp64_ctrl
  import oc_pkg::*;
#(
    localparam int unsigned LANES = OC_VAR_SLOTS / 4
) (
    input logic clk,
    input logic rst_n,

    // request
    input  logic        co_var_req_valid_c,
    input  oc_var_req_t co_var_req_c,
    output logic        var_co_req_ready_c,

    // lanes
    output logic [LANES-1:0]       ctrl_lane_valid_e0,
    output logic [LANES-1:0][63:0] ctrl_lane_a_e0,
    output logic [LANES-1:0][63:0] ctrl_lane_b_e0,
    output logic [LANES-1:0][63:0] ctrl_lane_c_e0,
    input  logic [LANES-1:0]       lane_ctrl_valid_e6,
    input  logic [LANES-1:0][63:0] lane_ctrl_result_e6,

    // response
    output logic        var_wb_rsp_valid_e8,
    output oc_var_rsp_t var_wb_rsp_e8,
    input  logic        wb_var_rsp_ready_w
);

  localparam int unsigned DATA_SLOTS = 2 * LANES;
  localparam int unsigned FMA_LATENCY = 6;
  // The request is registered once before the lanes, so the stage 1
  // products start from a flop instead of from the collector's dispatch.
  localparam int unsigned LATENCY = FMA_LATENCY + 1;
  // Credits cover the pipeline plus one cycle of FIFO turnaround
  localparam int unsigned DEPTH = LATENCY + 2;
  localparam logic [63:0] F64_ONE = 64'h3FF0_0000_0000_0000;
  localparam logic [63:0] F64_NEG_ZERO = 64'h8000_0000_0000_0000;

  // Response fields that ride beside the lanes
  typedef struct packed {
    logic [2:0]              chunk;
    logic                    last;
    logic [OC_VAR_SLOTS-1:0] mask;
    oc_wb_tag_t              tag;
  } ctrl_t;

  ctrl_t ctrl_c;
  logic  accept_c;

  assign ctrl_c.chunk = co_var_req_c.chunk;
  assign ctrl_c.last  = co_var_req_c.last;
  assign ctrl_c.mask  = co_var_req_c.mask;
  assign ctrl_c.tag   = co_var_req_c.tag;
  assign accept_c     = co_var_req_valid_c && var_co_req_ready_c;

  // ---- operands ----
  logic [LANES-1:0][63:0] op_a_c;
  logic [LANES-1:0][63:0] op_b_c;
  logic [LANES-1:0][63:0] op_c_c;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      op_a_c[i] = {co_var_req_c.a[2*i+1], co_var_req_c.a[2*i]};
      op_b_c[i] = {co_var_req_c.b[2*i+1], co_var_req_c.b[2*i]};
      op_c_c[i] = {co_var_req_c.c[2*i+1], co_var_req_c.c[2*i]};
      case (co_var_req_c.opcode)
        OC_OP_DADD: begin
          op_c_c[i] = op_b_c[i];
          op_b_c[i] = F64_ONE;
        end
        OC_OP_DMUL: op_c_c[i] = F64_NEG_ZERO;
        default: ;
      endcase
    end
  end

  // ---- request register ----
  logic  req_valid_e0;
  ctrl_t ctrl_e0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_e0 <= 1'b0;
    end else begin
      req_valid_e0 <= accept_c;
    end
  end

  // Payload register needs no reset: it is read only under its valid.
  always_ff @(posedge clk) begin
    if (accept_c) begin
      ctrl_e0        <= ctrl_c;
      ctrl_lane_a_e0 <= op_a_c;
      ctrl_lane_b_e0 <= op_b_c;
      ctrl_lane_c_e0 <= op_c_c;
    end
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      ctrl_lane_valid_e0[i] = req_valid_e0 && ctrl_e0.mask[2*i];
    end
  end

  // ---- control pipeline and result queue ----
  ctrl_t                                 head_ctrl;
  logic  [DATA_SLOTS-1:0][OC_WORD_W-1:0] lane_data_e6;
  logic  [DATA_SLOTS-1:0][OC_WORD_W-1:0] head_data;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      lane_data_e6[2*i]   = lane_ctrl_result_e6[i][31:0];
      lane_data_e6[2*i+1] = lane_ctrl_result_e6[i][63:32];
    end
  end

  oc_result_queue #(
      .CTRL_T  (ctrl_t),
      .DATA_T  (logic [DATA_SLOTS-1:0][OC_WORD_W-1:0]),
      .LATENCY (FMA_LATENCY),
      .DEPTH   (DEPTH),
      .COUNT_IN(1'b1)
  ) u_result (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (req_valid_e0),
      .in_ctrl     (ctrl_e0),
      .lane_data   (lane_data_e6),
      .out_valid   (var_wb_rsp_valid_e8),
      .out_ctrl    (head_ctrl),
      .out_data    (head_data),
      .out_ready   (wb_var_rsp_ready_w),
      .credit_ready(var_co_req_ready_c)
  );

  always_comb begin
    var_wb_rsp_e8       = '0;
    var_wb_rsp_e8.chunk = head_ctrl.chunk;
    var_wb_rsp_e8.last  = head_ctrl.last;
    var_wb_rsp_e8.mask  = head_ctrl.mask;
    var_wb_rsp_e8.tag   = head_ctrl.tag;
    for (int i = 0; i < DATA_SLOTS; i++) begin
      var_wb_rsp_e8.data[i] = head_data[i];
    end
  end

  // The lane valids repeat the control pipeline, and no FP64 opcode has a
  // modifier.
  logic unused_fp64;
  assign unused_fp64 = ^{lane_ctrl_valid_e6, co_var_req_c.modifier};

endmodule

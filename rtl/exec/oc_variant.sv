// ============================================================================
// oc_variant.sv : FP64 FMA lanes or INT8 dot-product lanes
// ============================================================================

module oc_variant
  import oc_pkg::*;
#(
    parameter oc_variant_e VARIANT = OC_BUILD_VARIANT
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        co_var_req_valid_c,
    input  oc_var_req_t co_var_req_c,
    output logic        var_co_req_ready_c,
    output logic        var_wb_rsp_valid_e8,
    output oc_var_rsp_t var_wb_rsp_e8,
    input  logic        wb_var_rsp_ready_w
);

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

  if (VARIANT == OC_VARIANT_COMPUTE) begin : g_fp64

    // ========================================================================
    // Compute build: four FP64 fused multiply-add lanes
    // ========================================================================

    localparam int unsigned LANES = OC_VAR_SLOTS / 4;
    localparam int unsigned DATA_SLOTS = 2 * LANES;
    localparam int unsigned FMA_LATENCY = 6;
    // The request is registered once before the lanes, so the stage 1
    // products start from a flop instead of from the collector's dispatch.
    localparam int unsigned LATENCY = FMA_LATENCY + 1;
    // Credits cover the pipeline plus one cycle of FIFO turnaround
    localparam int unsigned DEPTH = LATENCY + 2;
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
    localparam logic [63:0] F64_ONE = 64'h3FF0_0000_0000_0000;
    localparam logic [63:0] F64_NEG_ZERO = 64'h8000_0000_0000_0000;

    typedef struct packed {
      ctrl_t                                ctrl;
      logic [DATA_SLOTS-1:0][OC_WORD_W-1:0] data;
    } entry_t;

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
    logic                    req_valid_e0;
    ctrl_t                   ctrl_e0;
    logic  [LANES-1:0][63:0] op_a_e0;
    logic  [LANES-1:0][63:0] op_b_e0;
    logic  [LANES-1:0][63:0] op_c_e0;
    logic  [LANES-1:0]       lane_valid_e0;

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
        ctrl_e0 <= ctrl_c;
        op_a_e0 <= op_a_c;
        op_b_e0 <= op_b_c;
        op_c_e0 <= op_c_c;
      end
    end

    always_comb begin
      for (int i = 0; i < LANES; i++) begin
        lane_valid_e0[i] = req_valid_e0 && ctrl_e0.mask[2*i];
      end
    end

    // ---- lanes ----
    logic [LANES-1:0][63:0] result_e6;
    logic [LANES-1:0]       result_valid_e6;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      oc_fma #(
          .EXP_W     (11),
          .MAN_W     (52),
          .MUL_SLICES(8),
          .NORM_STAGE(1'b1)
      ) u_fma64 (
          .clk       (clk),
          .rst_n     (rst_n),
          .advance   (1'b1),
          .in_valid  (lane_valid_e0[lane]),
          .in_a      (op_a_e0[lane]),
          .in_b      (op_b_e0[lane]),
          .in_c      (op_c_e0[lane]),
          .out_valid (result_valid_e6[lane]),
          .out_result(result_e6[lane])
      );
    end

    // ---- control pipeline ----
    logic  [FMA_LATENCY-1:0] valid_q;
    ctrl_t                   ctrl_q  [FMA_LATENCY];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[FMA_LATENCY-2:0], req_valid_e0};
      end
    end

    // Payload registers need no reset: each is enabled only by its own valid.
    always_ff @(posedge clk) begin
      if (req_valid_e0) ctrl_q[0] <= ctrl_e0;
      for (int s = 1; s < FMA_LATENCY; s++) begin
        if (valid_q[s-1]) ctrl_q[s] <= ctrl_q[s-1];
      end
    end

    // ---- output queue ----
    entry_t               push_entry;
    entry_t               head_entry;
    logic                 fifo_in_ready;
    logic   [COUNT_W-1:0] fifo_count;
    logic   [COUNT_W-1:0] inflight;

    always_comb begin
      push_entry.ctrl = ctrl_q[FMA_LATENCY-1];
      for (int i = 0; i < LANES; i++) begin
        push_entry.data[2*i]   = result_e6[i][31:0];
        push_entry.data[2*i+1] = result_e6[i][63:32];
      end
    end

    oc_fifo #(
        .T    (entry_t),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_q[FMA_LATENCY-1]),
        .in_ready (fifo_in_ready),
        .in_data  (push_entry),
        .out_valid(var_wb_rsp_valid_e8),
        .out_ready(wb_var_rsp_ready_w),
        .out_data (head_entry),
        .count    (fifo_count)
    );

    assign inflight = COUNT_W'($countones({valid_q, req_valid_e0}));
    assign var_co_req_ready_c = (fifo_count + inflight) < COUNT_W'(DEPTH);

    always_comb begin
      var_wb_rsp_e8       = '0;
      var_wb_rsp_e8.chunk = head_entry.ctrl.chunk;
      var_wb_rsp_e8.last  = head_entry.ctrl.last;
      var_wb_rsp_e8.mask  = head_entry.ctrl.mask;
      var_wb_rsp_e8.tag   = head_entry.ctrl.tag;
      for (int i = 0; i < DATA_SLOTS; i++) begin
        var_wb_rsp_e8.data[i] = head_entry.data[i];
      end
    end

    // The lane valids repeat the control pipeline, the queue never refuses a
    // push under the credit count, and no FP64 opcode has a modifier.
    logic unused_fp64;
    assign unused_fp64 = ^{result_valid_e6, fifo_in_ready, co_var_req_c.modifier};

  end else begin : g_dp4a

    // ========================================================================
    // Inference build: sixteen INT8 dot-product lanes
    // ========================================================================

    localparam int unsigned LANES = OC_VAR_SLOTS;
    localparam int unsigned DP_LATENCY = 2;
    localparam int unsigned DEPTH = DP_LATENCY + 2;
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    typedef struct packed {
      ctrl_t                           ctrl;
      logic [LANES-1:0][OC_WORD_W-1:0] data;
    } entry_t;

    logic [LANES-1:0][OC_WORD_W-1:0] result_e2;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      oc_dp4a_lane u_dp4a (
          .clk          (clk),
          .rst_n        (rst_n),
          .in_valid     (accept_c && co_var_req_c.mask[lane]),
          .in_a_unsigned(co_var_req_c.modifier[0]),
          .in_b_unsigned(co_var_req_c.modifier[1]),
          .in_a         (co_var_req_c.a[lane]),
          .in_b         (co_var_req_c.b[lane]),
          .in_c         (co_var_req_c.c[lane]),
          .out_result_e2(result_e2[lane])
      );
    end

    // ---- control pipeline ----
    logic  [DP_LATENCY-1:0] valid_q;
    ctrl_t                  ctrl_q  [DP_LATENCY];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[DP_LATENCY-2:0], accept_c};
      end
    end

    // Payload registers need no reset: each is enabled only by its own valid.
    always_ff @(posedge clk) begin
      if (accept_c) ctrl_q[0] <= ctrl_c;
      for (int s = 1; s < DP_LATENCY; s++) begin
        if (valid_q[s-1]) ctrl_q[s] <= ctrl_q[s-1];
      end
    end

    // ---- output queue ----
    entry_t               push_entry;
    entry_t               head_entry;
    logic                 fifo_in_ready;
    logic   [COUNT_W-1:0] fifo_count;
    logic   [COUNT_W-1:0] inflight;

    assign push_entry.ctrl = ctrl_q[DP_LATENCY-1];
    assign push_entry.data = result_e2;

    oc_fifo #(
        .T    (entry_t),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_q[DP_LATENCY-1]),
        .in_ready (fifo_in_ready),
        .in_data  (push_entry),
        .out_valid(var_wb_rsp_valid_e8),
        .out_ready(wb_var_rsp_ready_w),
        .out_data (head_entry),
        .count    (fifo_count)
    );

    assign inflight = COUNT_W'($countones(valid_q));
    assign var_co_req_ready_c = (fifo_count + inflight) < COUNT_W'(DEPTH);

    always_comb begin
      var_wb_rsp_e8.chunk = head_entry.ctrl.chunk;
      var_wb_rsp_e8.last  = head_entry.ctrl.last;
      var_wb_rsp_e8.mask  = head_entry.ctrl.mask;
      var_wb_rsp_e8.tag   = head_entry.ctrl.tag;
      var_wb_rsp_e8.data  = head_entry.data;
    end

    // The queue never refuses a push under the credit count; the FP64
    // opcodes are illegal in this build, so the opcode is not decoded.
    logic unused_dp4a;
    assign unused_dp4a = ^{fifo_in_ready, co_var_req_c.opcode, co_var_req_c.modifier[3:2]};

  end

endmodule

// ============================================================================
// oc_lsu_event.sv : per-warp memory events to the sub-cores
// ============================================================================

module oc_lsu_event
  import oc_pkg::*;
  import oc_lsu_pkg::*;
#(
    parameter int unsigned NUM_SUBCORES = 4
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // entered, shared-store done
    input  logic                             l1q_ev_valid_m5,
    input  oc_sc_t                           l1q_ev_sc_m5,
    input  oc_mem_event_t                    l1q_ev_m5,
    // global store done
    input  logic          [NUM_SUBCORES-1:0] wt_ev_valid_a,
    input  oc_wslot_t     [NUM_SUBCORES-1:0] wt_ev_wslot_a,
    output logic          [NUM_SUBCORES-1:0] ev_wt_pop_a,
    // load done
    input  logic          [NUM_SUBCORES-1:0] ret_ev_valid_m7,
    input  oc_wslot_t     [NUM_SUBCORES-1:0] ret_ev_wslot_m7,
    output logic          [NUM_SUBCORES-1:0] ev_ret_pop_m7,
    // sub-core event ports
    output logic          [NUM_SUBCORES-1:0] lsu_sc_event_valid_m,
    output oc_mem_event_t [NUM_SUBCORES-1:0] lsu_sc_event_m
);

  // The in-order stream retires at most one instruction a cycle and its event
  // always wins the port, so one register per sub-core never overflows.
  // Store-done and load-done events wait in their queues and join the same
  // cycle when they name the same warp.
  for (genvar sc = 0; sc < NUM_SUBCORES; sc++) begin : g_port
    logic          stream_valid_q;
    // The stream never carries a load-done.
    // verilator lint_off UNUSEDSIGNAL
    oc_mem_event_t stream_q;
    // verilator lint_on UNUSEDSIGNAL
    logic          take_store;
    logic          take_load;
    oc_wslot_t     port_wslot;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_valid_q <= 1'b0;
        stream_q       <= '0;
      end else begin
        stream_valid_q <= l1q_ev_valid_m5 && (l1q_ev_sc_m5 == oc_sc_t'(sc));
        if (l1q_ev_valid_m5 && (l1q_ev_sc_m5 == oc_sc_t'(sc))) stream_q <= l1q_ev_m5;
      end
    end

    always_comb begin
      if (stream_valid_q) port_wslot = stream_q.wslot;
      else if (wt_ev_valid_a[sc]) port_wslot = wt_ev_wslot_a[sc];
      else port_wslot = ret_ev_wslot_m7[sc];
    end

    // A store-done from the stream and one from the tracker are never merged.
    assign take_store = wt_ev_valid_a[sc] && (wt_ev_wslot_a[sc] == port_wslot) &&
                        !(stream_valid_q && stream_q.store_done);
    assign take_load = ret_ev_valid_m7[sc] && (ret_ev_wslot_m7[sc] == port_wslot);

    assign ev_wt_pop_a[sc] = take_store;
    assign ev_ret_pop_m7[sc] = take_load;

    assign lsu_sc_event_valid_m[sc] = stream_valid_q || take_store || take_load;
    assign lsu_sc_event_m[sc].entered = stream_valid_q && stream_q.entered;
    assign lsu_sc_event_m[sc].store_done = (stream_valid_q && stream_q.store_done) || take_store;
    assign lsu_sc_event_m[sc].load_done = take_load;
    assign lsu_sc_event_m[sc].wslot = port_wslot;
  end

endmodule

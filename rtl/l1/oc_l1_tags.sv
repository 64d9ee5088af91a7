// ============================================================================
// oc_l1_tags.sv : L1 tags, valid and reserved bits, pseudo-LRU
// ============================================================================

module oc_l1_tags
  import oc_pkg::*;
#(
    parameter  int unsigned SET_W = 8,
    parameter  int unsigned TAG_W = 35,
    localparam int unsigned WAYS  = 4,
    localparam int unsigned SETS  = 1 << SET_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // ---- tag read, one cycle ahead of m2 ----
    input  logic [SET_W-1:0]            l1_tag_rd_set_m1,
    output logic [ WAYS-1:0][TAG_W-1:0] tag_l1_tags_m2,
    // ---- state of the set in m2 ----
    input  logic [SET_W-1:0]            l1_tag_set_m2,
    output logic [ WAYS-1:0]            tag_l1_valid_m2,
    output logic [ WAYS-1:0]            tag_l1_reserved_m2,
    output logic [      1:0]            tag_l1_victim_m2,
    output logic                        tag_l1_victim_ok_m2,
    // ---- allocation and hits from m2 ----
    input  logic                        l1_tag_alloc_m2,
    input  logic                        l1_tag_touch_m2,
    input  logic [      1:0]            l1_tag_way_m2,
    input  logic [TAG_W-1:0]            l1_tag_tag_m2,
    // ---- serve, write error and invalidate ----
    input  logic                        sv_tag_upd_m,
    input  logic [SET_W-1:0]            sv_tag_set_m,
    input  logic [      1:0]            sv_tag_way_m,
    input  logic                        sv_tag_install_m,
    input  logic                        wr_tag_inv_a,
    input  logic [SET_W-1:0]            wr_tag_set_a,
    input  logic [      1:0]            wr_tag_way_a,
    input  logic                        l1_tag_inval_m
);

  logic [SETS-1:0][WAYS-1:0] valid_q;
  logic [SETS-1:0][WAYS-1:0] reserved_q;
  logic [SETS-1:0][     2:0] plru_q;
  logic [     2:0]           plru;
  logic [     1:0]           plru_way;
  logic [WAYS-1:0]           way_mask;

  // ---- tag RAM ----
  for (genvar way = 0; way < WAYS; way++) begin : g_mask
    assign way_mask[way] = (l1_tag_way_m2 == 2'(way));
  end

  oc_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(WAYS * TAG_W)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(1'b1),
      .rd_addr(l1_tag_rd_set_m1),
      .rd_data(tag_l1_tags_m2),
      .wr_en(l1_tag_alloc_m2),
      .wr_addr(l1_tag_set_m2),
      .wr_data({WAYS{l1_tag_tag_m2}}),
      .wr_mask({
        {TAG_W{way_mask[3]}}, {TAG_W{way_mask[2]}}, {TAG_W{way_mask[1]}}, {TAG_W{way_mask[0]}}
      })
  );

  // ---- victim ----
  // Tree pseudo-LRU: bit 0 picks the half, bits 1 and 2 the way in each half.
  assign tag_l1_valid_m2 = valid_q[l1_tag_set_m2];
  assign tag_l1_reserved_m2 = reserved_q[l1_tag_set_m2];
  assign plru = plru_q[l1_tag_set_m2];
  assign plru_way = plru[0] ? {1'b1, plru[2]} : {1'b0, plru[1]};

  always_comb begin
    tag_l1_victim_m2 = plru_way;
    tag_l1_victim_ok_m2 = !tag_l1_reserved_m2[plru_way];
    if (tag_l1_reserved_m2[plru_way]) begin
      for (int way = WAYS - 1; way >= 0; way--) begin
        if (!tag_l1_reserved_m2[way]) begin
          tag_l1_victim_m2 = 2'(way);
          tag_l1_victim_ok_m2 = 1'b1;
        end
      end
    end
  end

  // ---- per-set state ----
  for (genvar set = 0; set < SETS; set++) begin : g_set
    logic in_m2;
    logic in_serve;
    logic in_error;

    assign in_m2 = (l1_tag_set_m2 == SET_W'(set));
    assign in_serve = sv_tag_upd_m && (sv_tag_set_m == SET_W'(set));
    assign in_error = wr_tag_inv_a && (wr_tag_set_a == SET_W'(set));

    for (genvar way = 0; way < WAYS; way++) begin : g_way
      logic alloc_here;
      logic serve_here;
      logic error_here;

      assign alloc_here = l1_tag_alloc_m2 && in_m2 && way_mask[way];
      assign serve_here = in_serve && (sv_tag_way_m == 2'(way));
      assign error_here = in_error && (wr_tag_way_a == 2'(way));

      // A write error or an invalidate wins over an install in the same cycle.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[set][way]    <= 1'b0;
          reserved_q[set][way] <= 1'b0;
        end else begin
          if (alloc_here) begin
            valid_q[set][way]    <= 1'b0;
            reserved_q[set][way] <= 1'b1;
          end else if (serve_here) begin
            valid_q[set][way]    <= sv_tag_install_m && !error_here && !l1_tag_inval_m;
            reserved_q[set][way] <= 1'b0;
          end else if (error_here || l1_tag_inval_m) begin
            valid_q[set][way] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) plru_q[set] <= '0;
      else if ((l1_tag_alloc_m2 || l1_tag_touch_m2) && in_m2) begin
        plru_q[set][0] <= !l1_tag_way_m2[1];
        if (l1_tag_way_m2[1]) plru_q[set][2] <= !l1_tag_way_m2[0];
        else plru_q[set][1] <= !l1_tag_way_m2[0];
      end
    end
  end

endmodule

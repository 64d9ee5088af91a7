// ============================================================================
// oc_writeback_tb.sv : write-back bound under an ALU flood
// ============================================================================

`timescale 1ns / 1ps

module oc_writeback_tb;

  import oc_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int unsigned WARP_SLOTS = 16;
  localparam int unsigned FLOOD_BANK = 0;
  localparam int unsigned DRAIN_CYCLES = 100;

  // Bounds of the write-back specification
  localparam int unsigned PORT_WAIT_MAX = 8;
  localparam int unsigned ZERO_WAIT_MAX = 7;
  localparam int unsigned WRITE_MAX = 23;
  // A taken result reaches the bank ports through the write register
  localparam int unsigned WRITE_DELAY = 1;

  localparam bit INT8 = (OC_BUILD_VARIANT == OC_VARIANT_INFERENCE);

  // Sources, told apart by the row range of their writes
  localparam int SRC_ALU = 0;
  localparam int SRC_SFU = 1;
  localparam int SRC_VAR = 2;
  localparam int SRC_LD = 3;
  localparam int SRC_ZERO = 4;
  localparam int SOURCES = 5;
  localparam int ROW_BASE[SOURCES] = '{0, 32, 64, 96, 112};
  localparam int ROW_SPAN[SOURCES] = '{32, 32, 32, 16, 16};
  localparam string SRC_NAME[SOURCES] = '{"ALU", "SFU", "variant", "load", "zeroing"};

  int unsigned                                            seed;
  int unsigned                                            flood_cycles;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                                                   clk = 1'b0;
  logic                                                   rst_n = 1'b0;

  logic                                                   lc_sc_warp_init_valid_l;
  oc_warp_init_t                                          lc_sc_warp_init_l;
  logic                                                   lc_sc_warp_free_valid_l;
  oc_wslot_t                                              lc_sc_warp_free_wslot_l;
  logic                                                   alu_wb_rsp_valid_e4;
  oc_alu_rsp_t                                            alu_wb_rsp_e4;
  logic                                                   sfu_wb_rsp_valid_e8;
  oc_sfu_rsp_t                                            sfu_wb_rsp_e8;
  logic                                                   wb_sfu_rsp_ready_w;
  logic                                                   var_wb_rsp_valid_e8;
  oc_var_rsp_t                                            var_wb_rsp_e8;
  logic                                                   wb_var_rsp_ready_w;
  logic                                                   lsu_sc_ld_rsp_valid_m7;
  oc_ld_rsp_t                                             lsu_sc_ld_rsp_m7;
  logic                                                   sc_lsu_ld_rsp_ready_w;
  logic                                                   lc_sc_rf_zero_valid_l;
  oc_rf_zero_t                                            lc_sc_rf_zero_l;
  logic                                                   sc_lc_rf_zero_ready_w;
  logic           [     OC_RF_BANKS-1:0]                  wb_rf_wr_valid_w;
  logic           [     OC_RF_BANKS-1:0][OC_RF_ROW_W-1:0] wb_rf_wr_row_w;
  oc_lane_mask_t  [     OC_RF_BANKS-1:0]                  wb_rf_wr_mask_w;
  oc_warp_data_t  [     OC_RF_BANKS-1:0]                  wb_rf_wr_data_w;
  logic           [OC_RELEASE_PORTS-1:0]                  wb_is_release_valid_w;
  oc_sb_release_t [OC_RELEASE_PORTS-1:0]                  wb_is_release_w;
  logic                                                   wb_is_pred_wr_valid_w;
  oc_pred_wr_t                                            wb_is_pred_wr_w;
  logic                                                   wb_is_fill_valid_w;
  oc_ld_rsp_t                                             wb_is_fill_w;

  oc_writeback #(
      .WARP_SLOTS(WARP_SLOTS)
  ) u_writeback (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lc_sc_warp_init_valid_l(lc_sc_warp_init_valid_l),
      .lc_sc_warp_init_l      (lc_sc_warp_init_l),
      .lc_sc_warp_free_valid_l(lc_sc_warp_free_valid_l),
      .lc_sc_warp_free_wslot_l(lc_sc_warp_free_wslot_l),
      .alu_wb_rsp_valid_e4    (alu_wb_rsp_valid_e4),
      .alu_wb_rsp_e4          (alu_wb_rsp_e4),
      .sfu_wb_rsp_valid_e8    (sfu_wb_rsp_valid_e8),
      .sfu_wb_rsp_e8          (sfu_wb_rsp_e8),
      .wb_sfu_rsp_ready_w     (wb_sfu_rsp_ready_w),
      .var_wb_rsp_valid_e8    (var_wb_rsp_valid_e8),
      .var_wb_rsp_e8          (var_wb_rsp_e8),
      .wb_var_rsp_ready_w     (wb_var_rsp_ready_w),
      .lsu_sc_ld_rsp_valid_m7 (lsu_sc_ld_rsp_valid_m7),
      .lsu_sc_ld_rsp_m7       (lsu_sc_ld_rsp_m7),
      .sc_lsu_ld_rsp_ready_w  (sc_lsu_ld_rsp_ready_w),
      .lc_sc_rf_zero_valid_l  (lc_sc_rf_zero_valid_l),
      .lc_sc_rf_zero_l        (lc_sc_rf_zero_l),
      .sc_lc_rf_zero_ready_w  (sc_lc_rf_zero_ready_w),
      .wb_rf_wr_valid_w       (wb_rf_wr_valid_w),
      .wb_rf_wr_row_w         (wb_rf_wr_row_w),
      .wb_rf_wr_mask_w        (wb_rf_wr_mask_w),
      .wb_rf_wr_data_w        (wb_rf_wr_data_w),
      .wb_is_release_valid_w  (wb_is_release_valid_w),
      .wb_is_release_w        (wb_is_release_w),
      .wb_is_pred_wr_valid_w  (wb_is_pred_wr_valid_w),
      .wb_is_pred_wr_w        (wb_is_pred_wr_w),
      .wb_is_fill_valid_w     (wb_is_fill_valid_w),
      .wb_is_fill_w           (wb_is_fill_w)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Expected bank writes
  // ==========================================================================

  // One result's writes, all in one cycle
  typedef struct {
    int                              present;
    logic [OC_RF_BANKS-1:0]          banks;
    logic [OC_RF_ROW_W-1:0]          row;
    oc_lane_mask_t [OC_RF_BANKS-1:0] mask;
    oc_warp_data_t [OC_RF_BANKS-1:0] data;
  } write_t;

  write_t      expected     [   SOURCES] [$];
  int          cycle;
  int          errors;
  int          written      [   SOURCES];
  int          longest_write[   SOURCES];
  int          longest_wait [   SOURCES];
  int          wait_now     [   SOURCES];
  int          next_row     [   SOURCES];
  oc_epoch_t   slot_epoch   [WARP_SLOTS];
  bit          flooding;

  // results presented and not yet accepted
  bit          sfu_busy;
  bit          var_busy;
  bit          ld_busy;
  bit          zero_busy;
  oc_sfu_rsp_t sfu_item;
  oc_var_rsp_t var_item;
  oc_ld_rsp_t  ld_item;
  oc_rf_zero_t zero_item;
  oc_alu_rsp_t alu_first;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic logic [OC_RF_ROW_W-1:0] take_row(int src);
    int row;
    row = ROW_BASE[src] + next_row[src];
    next_row[src] = (next_row[src] + 1) % ROW_SPAN[src];
    return OC_RF_ROW_W'(row);
  endfunction

  function automatic int source_of(logic [OC_RF_ROW_W-1:0] row);
    for (int src = SOURCES - 1; src >= 0; src--) if (int'(row) >= ROW_BASE[src]) return src;
    return 0;
  endfunction

  function automatic oc_wb_tag_t make_tag(int wslot, logic [OC_RF_BANK_W-1:0] bank,
                                          logic [OC_RF_ROW_W-1:0] row);
    oc_wb_tag_t tag;
    tag           = '0;
    tag.wslot     = oc_wslot_t'(wslot);
    tag.epoch     = slot_epoch[wslot];
    tag.sb_idx    = '0;
    tag.rd_loc    = '{bank: bank, row: row};
    tag.rd_hi_loc = '{bank: bank + 1'b1, row: row};
    tag.rd_wr     = 1'b1;
    return tag;
  endfunction

  function automatic write_t no_write();
    write_t w;
    w.present = cycle;
    w.banks   = '0;
    w.row     = '0;
    w.mask    = '0;
    w.data    = '0;
    return w;
  endfunction

  // ==========================================================================
  // Sources
  // ==========================================================================

  // ALU: both halves of one instruction in consecutive cycles, every cycle
  task automatic drive_alu();
    write_t w;
    alu_wb_rsp_valid_e4 = 1'b0;
    alu_wb_rsp_e4       = '0;
    if (!flooding && alu_first.half == 1'b0) return;
    alu_wb_rsp_valid_e4 = 1'b1;
    if (alu_first.half == 1'b1) begin
      alu_wb_rsp_e4      = alu_first;
      alu_wb_rsp_e4.half = 1'b1;
      alu_wb_rsp_e4.last = 1'b1;
      alu_wb_rsp_e4.mask = 16'($urandom);
      for (int lane = 0; lane < OC_HALF_LANES; lane++) alu_wb_rsp_e4.data[lane] = $urandom;
      w                   = no_write();
      w.banks[FLOOD_BANK] = 1'b1;
      w.row               = alu_first.tag.rd_loc.row;
      w.mask[FLOOD_BANK]  = {alu_wb_rsp_e4.mask, alu_first.mask};
      w.data[FLOOD_BANK]  = {alu_wb_rsp_e4.data, alu_first.data};
      expected[SRC_ALU].push_back(w);
      alu_first.half = 1'b0;
    end else begin
      alu_first      = '0;
      alu_first.tag  = make_tag(0, OC_RF_BANK_W'(FLOOD_BANK), take_row(SRC_ALU));
      alu_first.mask = 16'($urandom);
      for (int lane = 0; lane < OC_HALF_LANES; lane++) alu_first.data[lane] = $urandom;
      alu_wb_rsp_e4  = alu_first;
      alu_first.half = 1'b1;  // the second half is due next cycle
    end
  endtask

  task automatic new_sfu();
    write_t w;
    int     lane;
    sfu_item            = '0;
    sfu_item.chunk      = 3'($urandom);
    sfu_item.last       = 1'($urandom);
    sfu_item.mask       = 4'($urandom);
    sfu_item.tag        = make_tag(1, OC_RF_BANK_W'(FLOOD_BANK), take_row(SRC_SFU));
    w                   = no_write();
    w.banks[FLOOD_BANK] = 1'b1;
    w.row               = sfu_item.tag.rd_loc.row;
    for (int i = 0; i < OC_SFU_LANES; i++) begin
      sfu_item.data[i]         = $urandom;
      lane                     = int'(sfu_item.chunk) * OC_SFU_LANES + i;
      w.mask[FLOOD_BANK][lane] = sfu_item.mask[i];
      w.data[FLOOD_BANK][lane] = sfu_item.data[i];
    end
    expected[SRC_SFU].push_back(w);
    sfu_busy = 1'b1;
  endtask

  // FP64 pairs alternate between the flooded bank low and the flooded bank high
  task automatic new_var();
    write_t                    w;
    int                        lane;
    logic   [OC_RF_BANK_W-1:0] lo_bank;
    logic   [OC_RF_BANK_W-1:0] hi_bank;
    lo_bank        = OC_RF_BANK_W'(FLOOD_BANK) - OC_RF_BANK_W'(INT8 ? 0 : $urandom_range(1));
    hi_bank        = lo_bank + 1'b1;
    var_item       = '0;
    var_item.chunk = INT8 ? 3'($urandom_range(1)) : 3'($urandom);
    var_item.last  = 1'($urandom);
    var_item.tag   = make_tag(2, lo_bank, take_row(SRC_VAR));
    for (int i = 0; i < OC_VAR_SLOTS; i++) var_item.data[i] = $urandom;
    w                = no_write();
    w.row            = var_item.tag.rd_loc.row;
    w.banks[lo_bank] = 1'b1;
    if (INT8) begin
      var_item.mask = 16'($urandom);
      for (int i = 0; i < OC_VAR_SLOTS; i++) begin
        lane                  = int'(var_item.chunk[0]) * OC_VAR_SLOTS + i;
        w.mask[lo_bank][lane] = var_item.mask[i];
        w.data[lo_bank][lane] = var_item.data[i];
      end
    end else begin
      w.banks[hi_bank] = 1'b1;
      for (int i = 0; i < 4; i++) begin
        logic on;
        on                    = 1'($urandom);
        var_item.mask[2*i]    = on;
        var_item.mask[2*i+1]  = on;
        lane                  = int'(var_item.chunk) * 4 + i;
        w.mask[lo_bank][lane] = on;
        w.mask[hi_bank][lane] = on;
        w.data[lo_bank][lane] = var_item.data[2*i];
        w.data[hi_bank][lane] = var_item.data[2*i+1];
      end
    end
    expected[SRC_VAR].push_back(w);
    var_busy = 1'b1;
  endtask

  task automatic new_ld();
    write_t w;
    ld_item      = '0;
    ld_item.mask = 32'($urandom);
    if (ld_item.mask == '0) ld_item.mask[0] = 1'b1;
    ld_item.last = 1'($urandom);
    ld_item.tag  = make_tag(3, OC_RF_BANK_W'(FLOOD_BANK), take_row(SRC_LD));
    for (int lane = 0; lane < OC_LANES; lane++) ld_item.data[lane] = $urandom;
    w                   = no_write();
    w.banks[FLOOD_BANK] = 1'b1;
    w.row               = ld_item.tag.rd_loc.row;
    w.mask[FLOOD_BANK]  = ld_item.mask;
    w.data[FLOOD_BANK]  = ld_item.data;
    expected[SRC_LD].push_back(w);
    ld_busy = 1'b1;
  endtask

  task automatic new_zero();
    write_t w;
    zero_item.loc       = '{bank: OC_RF_BANK_W'(FLOOD_BANK), row: take_row(SRC_ZERO)};
    w                   = no_write();
    w.banks[FLOOD_BANK] = 1'b1;
    w.row               = zero_item.loc.row;
    w.mask[FLOOD_BANK]  = '1;
    expected[SRC_ZERO].push_back(w);
    zero_busy = 1'b1;
  endtask

  task automatic drive_inputs();
    drive_alu();
    if (flooding && !sfu_busy) new_sfu();
    if (flooding && !var_busy) new_var();
    if (flooding && !ld_busy) new_ld();
    if (flooding && !zero_busy) new_zero();
    sfu_wb_rsp_valid_e8    = sfu_busy;
    sfu_wb_rsp_e8          = sfu_item;
    var_wb_rsp_valid_e8    = var_busy;
    var_wb_rsp_e8          = var_item;
    lsu_sc_ld_rsp_valid_m7 = ld_busy;
    lsu_sc_ld_rsp_m7       = ld_item;
    lc_sc_rf_zero_valid_l  = zero_busy;
    lc_sc_rf_zero_l        = zero_item;
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic count_wait(int src, bit waiting, int limit);
    if (!waiting) begin
      wait_now[src] = 0;
      return;
    end
    wait_now[src]++;
    if (wait_now[src] > longest_wait[src]) longest_wait[src] = wait_now[src];
    if (wait_now[src] == limit + 1)
      fail($sformatf("%s port waits more than %0d cycles", SRC_NAME[src], limit));
  endtask

  task automatic check_writes();
    write_t seen[SOURCES];
    for (int src = 0; src < SOURCES; src++) seen[src] = no_write();
    for (int bank = 0; bank < OC_RF_BANKS; bank++) begin
      int src;
      if (!wb_rf_wr_valid_w[bank]) continue;
      src                   = source_of(wb_rf_wr_row_w[bank]);
      seen[src].banks[bank] = 1'b1;
      seen[src].row         = wb_rf_wr_row_w[bank];
      seen[src].mask[bank]  = wb_rf_wr_mask_w[bank];
      seen[src].data[bank]  = wb_rf_wr_data_w[bank];
    end
    for (int src = 0; src < SOURCES; src++) begin
      write_t want;
      int     late;
      if (seen[src].banks == '0) continue;
      if (expected[src].size() == 0) begin
        fail($sformatf("%s write without a result", SRC_NAME[src]));
        continue;
      end
      want = expected[src].pop_front();
      late = cycle - want.present;
      if (seen[src].banks != want.banks || seen[src].row != want.row)
        fail($sformatf(
             "%s write to banks %b row %0d, expected banks %b row %0d",
             SRC_NAME[src],
             seen[src].banks,
             seen[src].row,
             want.banks,
             want.row
             ));
      for (int bank = 0; bank < OC_RF_BANKS; bank++) begin
        if (!want.banks[bank]) continue;
        if (seen[src].mask[bank] != want.mask[bank])
          fail($sformatf(
               "%s write mask %h in bank %0d, expected %h",
               SRC_NAME[src],
               seen[src].mask[bank],
               bank,
               want.mask[bank]
               ));
        for (int lane = 0; lane < OC_LANES; lane++)
        if (want.mask[bank][lane] && seen[src].data[bank][lane] !== want.data[bank][lane])
          fail($sformatf(
               "%s data lane %0d bank %0d: got %h expected %h",
               SRC_NAME[src],
               lane,
               bank,
               seen[src].data[bank][lane],
               want.data[bank][lane]
               ));
      end
      if (src == SRC_ALU && late != int'(WRITE_DELAY))
        fail($sformatf("ALU write %0d cycles after the second half", late));
      if (src != SRC_ALU && late > int'(WRITE_MAX + WRITE_DELAY))
        fail($sformatf("%s write %0d cycles after it was presented", SRC_NAME[src], late));
      if (late > longest_write[src]) longest_write[src] = late;
      written[src]++;
    end
  endtask

  task automatic sample_outputs();
    count_wait(SRC_SFU, sfu_wb_rsp_valid_e8 && !wb_sfu_rsp_ready_w, PORT_WAIT_MAX);
    count_wait(SRC_VAR, var_wb_rsp_valid_e8 && !wb_var_rsp_ready_w, PORT_WAIT_MAX);
    count_wait(SRC_LD, lsu_sc_ld_rsp_valid_m7 && !sc_lsu_ld_rsp_ready_w, PORT_WAIT_MAX);
    count_wait(SRC_ZERO, lc_sc_rf_zero_valid_l && !sc_lc_rf_zero_ready_w, ZERO_WAIT_MAX);
    if (sfu_wb_rsp_valid_e8 && wb_sfu_rsp_ready_w) sfu_busy = 1'b0;
    if (var_wb_rsp_valid_e8 && wb_var_rsp_ready_w) var_busy = 1'b0;
    if (lsu_sc_ld_rsp_valid_m7 && sc_lsu_ld_rsp_ready_w) ld_busy = 1'b0;
    if (lc_sc_rf_zero_valid_l && sc_lc_rf_zero_ready_w) zero_busy = 1'b0;
    check_writes();
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", flood_cycles)) flood_cycles = 4000;
    void'($urandom(seed));

    errors   = 0;
    cycle    = 0;
    flooding = 1'b0;
    {sfu_busy, var_busy, ld_busy, zero_busy} = '0;
    alu_first = '0;
    for (int src = 0; src < SOURCES; src++) begin
      written[src]       = 0;
      longest_write[src] = 0;
      longest_wait[src]  = 0;
      wait_now[src]      = 0;
      next_row[src]      = 0;
    end
    for (int slot = 0; slot < WARP_SLOTS; slot++) slot_epoch[slot] = oc_epoch_t'($urandom);

    lc_sc_warp_init_valid_l = 1'b0;
    lc_sc_warp_init_l       = '0;
    lc_sc_warp_free_valid_l = 1'b0;
    lc_sc_warp_free_wslot_l = '0;
    alu_wb_rsp_valid_e4     = 1'b0;
    alu_wb_rsp_e4           = '0;
    sfu_wb_rsp_valid_e8     = 1'b0;
    sfu_wb_rsp_e8           = '0;
    var_wb_rsp_valid_e8     = 1'b0;
    var_wb_rsp_e8           = '0;
    lsu_sc_ld_rsp_valid_m7  = 1'b0;
    lsu_sc_ld_rsp_m7        = '0;
    lc_sc_rf_zero_valid_l   = 1'b0;
    lc_sc_rf_zero_l         = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // warp setup of the four writing slots
    for (int slot = 0; slot < 4; slot++) begin
      lc_sc_warp_init_valid_l = 1'b1;
      lc_sc_warp_init_l       = '0;
      lc_sc_warp_init_l.wslot = oc_wslot_t'(slot);
      lc_sc_warp_init_l.epoch = slot_epoch[slot];
      @(negedge clk);
    end
    lc_sc_warp_init_valid_l = 1'b0;

    // flood, then drain
    flooding = 1'b1;
    for (int n = 0; n < int'(flood_cycles) + int'(DRAIN_CYCLES); n++) begin
      if (n == int'(flood_cycles)) flooding = 1'b0;
      drive_inputs();
      #1;
      sample_outputs();
      @(negedge clk);
      cycle++;
    end

    for (int src = 0; src < SOURCES; src++) begin
      if (expected[src].size() != 0)
        fail($sformatf("%0d %s results never written", expected[src].size(), SRC_NAME[src]));
      if (written[src] < int'(flood_cycles) / 32)
        fail($sformatf("%s wrote only %0d results", SRC_NAME[src], written[src]));
      $display("%-8s %5d writes, longest port wait %2d cycles, longest presentation to write %2d",
               SRC_NAME[src], written[src], longest_wait[src], longest_write[src]);
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule

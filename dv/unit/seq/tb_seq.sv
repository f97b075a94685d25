// ============================================================================
// tb_seq.sv  Unit test of the register, table and APB unit
// ============================================================================

// The model mixes widths freely, so width warnings are waived here.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_seq;

  parameter NKR_ANTENNAS = 64;
  parameter NKR_LAYERS = 16;
  parameter NKR_PRBS = 273;

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  import "DPI-C" function longint nkr_regs_value(string name);
  import "DPI-C" function int unsigned nkr_regs_bundle(
    int unsigned p,
    int unsigned l,
    int unsigned zf,
    int unsigned f
  );
  import "DPI-C" function int unsigned nkr_regs_scale(
    int unsigned sum_hi,
    int unsigned sum_lo,
    int unsigned count
  );
  import "DPI-C" function int unsigned nkr_regs_prb(
    int unsigned first,
    int unsigned count
  );
  import "DPI-C" function int unsigned nkr_regs_commit(
    int unsigned sfn,
    int unsigned slot,
    int unsigned arm
  );

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  // clk is the 491.52 MHz core clock. pclk is picked by the seed from a set
  // of periods unrelated to it, slower and faster.
  int   pclk_choice = 0;
  logic clk;
  logic pclk;
  logic core_rst_raw_n;
  logic presetn;
  wire  rst_n;

  // Both resets assert at once, as power-on resets would
  initial begin
    core_rst_raw_n = 1'b1;
    presetn = 1'b1;
    #0.1ns;
    core_rst_raw_n = 1'b0;
    presetn = 1'b0;
  end

  initial begin
    clk = 1'b0;
    forever #1.0175ns clk = !clk;
  end

  initial begin
    pclk = 1'b0;
    wait (pclk_choice != 0);
    forever begin
      case (pclk_choice)
        1: #3.655ns;
        2: #0.685ns;
        default: #1.585ns;
      endcase
      pclk = !pclk;
    end
  end

  nkr_reset_sync u_core_rst (
      .clk      (clk),
      .rst_n_in (core_rst_raw_n),
      .rst_n_out(rst_n)
  );

  // ==========================================================================
  // Unit under test
  // ==========================================================================
  localparam int TABLE_W = NKR_SLOTS * NKR_SYMBOLS * NKR_CLASS_W;

  logic                    psel = 1'b0;
  logic                    penable = 1'b0;
  logic                    pwrite = 1'b0;
  logic [            15:0] paddr = 16'd0;
  logic [            31:0] pwdata = 32'd0;
  wire  [            31:0] prdata;
  wire                     pready;
  wire                     pslverr;
  wire                     irq;

  wire  [  NKR_SNAP_W-1:0] cfg_snap;
  wire  [             3:0] cfg_gain_ref;
  wire  [            15:0] cfg_noise_floor;
  wire  [            15:0] cfg_zf_thresh;
  wire  [            15:0] cfg_mmse_thresh;
  wire  [            15:0] cfg_bundle_timeout;
  wire  [            15:0] cfg_child_timeout;
  wire  [            15:0] cfg_merge_timeout;
  wire                     cfg_root;
  wire                     cfg_parent_en;
  wire  [             1:0] cfg_child_en;
  wire                     cfg_ul_en;
  wire                     cfg_dl_en;

  logic                    ing_slot_start = 1'b0;
  logic [   NKR_SFN_W-1:0] ing_slot_sfn = '0;
  logic [  NKR_SLOT_W-1:0] ing_slot_slot = '0;
  wire  [     TABLE_W-1:0] seq_sched_table;

  logic [   NKR_ERR_W-1:0] top_err = '0;
  logic [   NKR_CNT_W-1:0] top_cnt = '0;
  logic [NKR_ANTENNAS-1:0] ing_sat_inc = '0;
  logic [NKR_ANTENNAS-1:0] dl_sat_inc = '0;
  logic                    ing_pwr_valid = 1'b0;
  logic [            18:0] ing_pwr_tag = '0;
  logic [            47:0] ing_pwr_sum = '0;
  logic [            31:0] ing_pwr_count = '0;
  logic [             3:0] lnk_link_up = '0;
  logic [             2:0] lnk_stale_epoch = '0;

  wire                     seq_pil_req;
  wire                     seq_pil_we;
  wire  [            11:0] seq_pil_addr;
  wire  [            31:0] seq_pil_wdata;
  logic                    che_pil_ack;
  logic [            31:0] che_pil_rdata;

  wire                     seq_cal_req;
  wire                     seq_cal_we;
  wire  [   NKR_ANT_W-1:0] seq_cal_addr;
  wire  [            31:0] seq_cal_wdata;
  logic                    dl_cal_ack;
  logic                    dl_cal_err;
  logic [            31:0] dl_cal_rdata;

  nkr_seq #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .pclk              (pclk),
      .presetn           (presetn),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .cfg_snap          (cfg_snap),
      .cfg_gain_ref      (cfg_gain_ref),
      .cfg_noise_floor   (cfg_noise_floor),
      .cfg_zf_thresh     (cfg_zf_thresh),
      .cfg_mmse_thresh   (cfg_mmse_thresh),
      .cfg_bundle_timeout(cfg_bundle_timeout),
      .cfg_child_timeout (cfg_child_timeout),
      .cfg_merge_timeout (cfg_merge_timeout),
      .cfg_root          (cfg_root),
      .cfg_parent_en     (cfg_parent_en),
      .cfg_child_en      (cfg_child_en),
      .cfg_ul_en         (cfg_ul_en),
      .cfg_dl_en         (cfg_dl_en),
      .ing_slot_start    (ing_slot_start),
      .ing_slot_sfn      (ing_slot_sfn),
      .ing_slot_slot     (ing_slot_slot),
      .seq_sched_table   (seq_sched_table),
      .top_err           (top_err),
      .top_cnt           (top_cnt),
      .ing_sat_inc       (ing_sat_inc),
      .dl_sat_inc        (dl_sat_inc),
      .ing_pwr_valid     (ing_pwr_valid),
      .ing_pwr_tag       (ing_pwr_tag),
      .ing_pwr_sum       (ing_pwr_sum),
      .ing_pwr_count     (ing_pwr_count),
      .lnk_link_up       (lnk_link_up),
      .lnk_stale_epoch   (lnk_stale_epoch),
      .seq_pil_req       (seq_pil_req),
      .seq_pil_we        (seq_pil_we),
      .seq_pil_addr      (seq_pil_addr),
      .seq_pil_wdata     (seq_pil_wdata),
      .che_pil_ack       (che_pil_ack),
      .che_pil_rdata     (che_pil_rdata),
      .seq_cal_req       (seq_cal_req),
      .seq_cal_we        (seq_cal_we),
      .seq_cal_addr      (seq_cal_addr),
      .seq_cal_wdata     (seq_cal_wdata),
      .dl_cal_ack        (dl_cal_ack),
      .dl_cal_err        (dl_cal_err),
      .dl_cal_rdata      (dl_cal_rdata)
  );

  // ==========================================================================
  // Random numbers and errors
  // ==========================================================================
  int unsigned rng;
  int          errors = 0;
  string       first_error = "";

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int unsigned pick(int unsigned limit);
    return next_random() % limit;
  endfunction

  task automatic error(string message);
    if (errors < 30) begin
      $display("ERROR at %0t: %s", $time, message);
    end
    if (errors == 0) begin
      first_error = message;
    end
    errors++;
  endtask

  task automatic check_value(string what, longint got, longint expected);
    if (got !== expected) begin
      error($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, expected));
    end
  endtask

  // ==========================================================================
  // Register map model
  // ==========================================================================
  localparam int CFG_REGS = 11;
  localparam int ERR_BITS = 25;
  localparam bit [31:0] ERR_ALL = (32'd1 << ERR_BITS) - 1;

  // Field masks of CFG_LAYERS to CFG_MTO, from the interface datasheet
  bit [31:0] cfg_masks[CFG_REGS] = '{
      32'h0000_001F,
      32'h01FF_01FF,
      32'h0701_0707,
      32'h0000_000F,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF
  };

  bit [31:0] cfg_reset_values[CFG_REGS];
  bit [31:0] exp_shadow[CFG_REGS];
  bit [31:0] exp_active[CFG_REGS];
  bit [31:0] exp_role;
  bit [9:0] exp_target_sfn;
  bit [4:0] exp_target_slot;
  bit exp_armed;
  bit exp_cur_valid;
  bit [9:0] exp_cur_sfn;
  bit [4:0] exp_cur_slot;
  bit [27:0] exp_sched[NKR_SLOTS];
  bit [31:0] exp_err;
  bit [31:0] exp_irq_en;
  longint exp_cnt[NKR_CNT_REGS];
  int exp_sat[NKR_ANTENNAS];
  int exp_dl_sat[NKR_ANTENNAS];
  bit [31:0] exp_pilot[4096];
  bit exp_pilot_known[4096];

  function automatic void model_reset();
    int k_reset = (NKR_LAYERS < 16) ? NKR_LAYERS : 16;
    int count_reset = (NKR_PRBS < 273) ? NKR_PRBS : 273;
    cfg_reset_values = '{
        k_reset,
        count_reset << 16,
        (4 << 24) | (4 << 8) | 2,
        0,
        32'h0400,
        32'h0010,
        32'h4000,
        0,
        32768,
        4096,
        4096
    };
    exp_shadow = cfg_reset_values;
    exp_active = cfg_reset_values;
    exp_role = 0;
    exp_target_sfn = 0;
    exp_target_slot = 0;
    exp_armed = 0;
    exp_cur_valid = 0;
    foreach (exp_sched[s]) exp_sched[s] = 0;
    exp_err = 0;
    exp_irq_en = 0;
    foreach (exp_cnt[n]) exp_cnt[n] = 0;
    foreach (exp_sat[a]) exp_sat[a] = 0;
    foreach (exp_dl_sat[a]) exp_dl_sat[a] = 0;
    foreach (exp_pilot_known[k]) exp_pilot_known[k] = 0;
  endfunction

  // Addresses listed in the register map
  function automatic bit mapped(int unsigned address);
    if (address[1:0] != 0) return 0;
    if (address <= 32'h0008) return 1;
    if (address >= 32'h0010 && address <= 32'h005C) return 1;
    if (address >= 32'h0080 && address <= 32'h00C0) return 1;
    if (address >= 32'h0110 && address <= 32'h0138) return 1;
    if (address >= 32'h0400 && address < 32'h0400 + 4 * NKR_SLOTS) return 1;
    if (address >= 32'h0800 && address < 32'h0800 + 4 * NKR_ANTENNAS) return 1;
    if (address >= 32'h0C00 && address < 32'h0C00 + 4 * NKR_ANTENNAS) return 1;
    if (address >= 32'h4000 && address <= 32'h7FFC) return 1;
    if (address >= 32'h8000 && address < 32'h8000 + 4 * NKR_ANTENNAS) return 1;
    return 0;
  endfunction

  // Legality of a configuration set as the interface datasheet states it
  function automatic bit legal_set(bit [31:0] set[CFG_REGS]);
    int k = set[0] & 32'h1F;
    int first = set[1] & 32'h1FF;
    int count = (set[1] >> 16) & 32'h1FF;
    int p = set[2] & 7;
    int l = (set[2] >> 8) & 7;
    int f = (set[2] >> 24) & 7;
    int min_pc;
    int bundles;
    if (p != 1 && p != 2 && p != 4) return 0;
    if (l != 2 && l != 4) return 0;
    if (f < 1 || f > 6) return 0;
    if (count < 1 || first + count > NKR_PRBS) return 0;
    min_pc = (p < count) ? p : count;
    if (k < 1 || k > NKR_LAYERS || k > 12 * min_pc) return 0;
    bundles = count / p;
    if (bundles < 1) bundles = 1;
    if (bundles > NKR_PRBS / 2) return 0;
    return 1;
  endfunction

  function automatic bit [NKR_SNAP_W-1:0] snap_of(bit [31:0] set[CFG_REGS]);
    bit [NKR_SNAP_W-1:0] snap = '0;
    snap[4:0] = set[0][4:0];
    snap[7:5] = set[2][10:8];
    snap[10:8] = set[2][2:0];
    snap[13:11] = set[2][26:24];
    snap[14] = set[2][16];
    snap[23:15] = set[1][8:0];
    snap[32:24] = set[1][24:16];
    snap[40:33] = set[7][7:0];
    return snap;
  endfunction

  // ==========================================================================
  // APB master
  // ==========================================================================
  int apb_timeout = 2000;
  longint apb_transfers = 0;
  longint apb_cycles = 0;

  // Transfer time bound of the interface datasheet, from the setup phase to
  // the edge that samples PREADY, with the core out of reset throughout
  localparam int APB_BOUND_PCLK = 10;
  localparam int APB_BOUND_CLK = 24;
  realtime pclk_period;
  realtime apb_time_max = 0;
  real apb_bound_use_max = 0.0;
  longint apb_timed = 0;

  // Edges of the last transfer: the one that samples its setup phase and the
  // one that samples PREADY
  realtime apb_setup_time;
  realtime apb_done_time;

  task automatic apb_xfer(input bit write, input bit [15:0] address, input bit [31:0] wdata,
                          output bit [31:0] rdata, output bit slverr, output bit aborted);
    int waited = 0;
    realtime start_time;
    bit core_up_throughout;
    aborted = 0;
    slverr  = 0;
    rdata   = 0;
    @(posedge pclk);
    start_time = $realtime;
    core_up_throughout = rst_n === 1'b1;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= wdata;
    @(posedge pclk);
    apb_setup_time = $realtime;
    penable <= 1'b1;
    forever begin
      @(posedge pclk);
      waited++;
      if (!presetn) begin
        aborted = 1;
        break;
      end
      if (rst_n !== 1'b1) core_up_throughout = 0;
      if (pready) begin
        realtime elapsed = $realtime - start_time;
        realtime bound = APB_BOUND_PCLK * pclk_period + APB_BOUND_CLK * 2.035ns;
        apb_done_time = $realtime;
        rdata = prdata;
        slverr = pslverr;
        if (core_up_throughout && !che_stall) begin
          apb_timed++;
          if (elapsed > apb_time_max) apb_time_max = elapsed;
          if (elapsed / bound > apb_bound_use_max) apb_bound_use_max = elapsed / bound;
          if (elapsed > bound) begin
            error($sformatf("APB transfer to 0x%04h took %0.1f ns, bound %0.1f ns", address,
                            elapsed / 1ns, bound / 1ns));
          end
        end
        break;
      end
      if (waited > apb_timeout) begin
        error($sformatf("APB transfer to 0x%04h never completed", address));
        aborted = 1;
        break;
      end
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    apb_transfers++;
    apb_cycles += waited + 1;
  endtask

  task automatic apb_write(bit [15:0] address, bit [31:0] wdata, bit expect_err = 0);
    bit [31:0] rdata;
    bit slverr;
    bit aborted;
    apb_xfer(1, address, wdata, rdata, slverr, aborted);
    if (!aborted) begin
      check_value($sformatf("PSLVERR of write 0x%04h", address), slverr, expect_err);
    end
  endtask

  task automatic apb_read(bit [15:0] address, output bit [31:0] rdata, input bit expect_err = 0);
    bit slverr;
    bit aborted;
    apb_xfer(0, address, 0, rdata, slverr, aborted);
    if (!aborted) begin
      check_value($sformatf("PSLVERR of read 0x%04h", address), slverr, expect_err);
      if (slverr) begin
        check_value($sformatf("read data with PSLVERR at 0x%04h", address), rdata, 0);
      end
    end
  endtask

  task automatic apb_check(bit [15:0] address, bit [31:0] expected, string what);
    bit [31:0] rdata;
    apb_read(address, rdata);
    check_value($sformatf("%s (0x%04h)", what, address), rdata, expected);
  endtask

  // ==========================================================================
  // Stand-in table ports
  // ==========================================================================
  // The pilot stand-in serves each request once after a random delay that
  // stands for pilot traffic, or holds it while che_stall is set.
  bit     [31:0] che_mem           [4096];
  bit            che_stall = 0;
  int            che_max_delay = 6;
  longint        che_accesses = 0;

  initial begin
    int delay;
    bit [11:0] address;
    che_pil_ack   = 1'b0;
    che_pil_rdata = 32'd0;
    forever begin
      @(posedge clk);
      che_pil_ack   <= 1'b0;
      che_pil_rdata <= 32'd0;
      if (rst_n && seq_pil_req && !che_pil_ack) begin
        delay   = pick(che_max_delay + 1);
        address = seq_pil_addr;
        while ((delay > 0 || che_stall) && rst_n) begin
          @(posedge clk);
          if (!che_stall) delay--;
        end
        if (rst_n && seq_pil_req) begin
          if (seq_pil_we) begin
            che_mem[address] = seq_pil_wdata;
          end
          che_pil_ack   <= 1'b1;
          che_pil_rdata <= seq_pil_we ? 32'd0 : che_mem[address];
          che_accesses++;
        end
      end
    end
  end

  // The calibration stand-in is the release tie-off (acknowledge at once
  // with an error) unless cal_present is set.
  bit [31:0] cal_mem         [NKR_ANTENNAS];
  bit        cal_present = 0;

  always_comb begin
    dl_cal_ack   = seq_cal_req;
    dl_cal_err   = !cal_present;
    dl_cal_rdata = (cal_present && !seq_cal_we) ? cal_mem[seq_cal_addr] : 32'd0;
  end

  always @(posedge clk) begin
    if (cal_present && seq_cal_req && seq_cal_we) begin
      cal_mem[seq_cal_addr] <= seq_cal_wdata;
    end
  end

  // ==========================================================================
  // Core-domain stimulus
  // ==========================================================================
  // The STALE_EPOCH bit of a mask is driven as the link's port pulses, and
  // a saturation mask comes with a downlink mask of its own.
  task automatic pulse_events(bit [NKR_ERR_W-1:0] err_mask, bit [NKR_CNT_W-1:0] cnt_mask,
                              bit [NKR_ANTENNAS-1:0] sat_mask);
    bit [2:0] stale = err_mask[NKR_ERR_STALE_EPOCH] ? 3'(next_random() % 7 + 1) : 3'd0;
    bit [NKR_ANTENNAS-1:0] dl_mask = (sat_mask != '0) ? random_sat_mask() : '0;
    @(negedge clk);
    top_err         = err_mask & ~(32'd1 << NKR_ERR_STALE_EPOCH);
    top_cnt         = cnt_mask;
    ing_sat_inc     = sat_mask;
    dl_sat_inc      = dl_mask;
    lnk_stale_epoch = stale;
    @(negedge clk);
    top_err         = '0;
    top_cnt         = '0;
    ing_sat_inc     = '0;
    dl_sat_inc      = '0;
    lnk_stale_epoch = '0;
    exp_err |= err_mask & ERR_ALL;
    for (int n = 0; n < NKR_CNT_W; n++) begin
      if (cnt_mask[n] && exp_cnt[n] != 64'hFFFF_FFFF) exp_cnt[n]++;
    end
    if (stale != 3'd0 && exp_cnt[NKR_CNT_STALE_EPOCH] != 64'hFFFF_FFFF)
      exp_cnt[NKR_CNT_STALE_EPOCH]++;
    for (int a = 0; a < NKR_ANTENNAS; a++) begin
      if (sat_mask[a] && exp_sat[a] != 16'hFFFF) exp_sat[a]++;
      if (dl_mask[a] && exp_dl_sat[a] != 16'hFFFF) exp_dl_sat[a]++;
    end
  endtask

  function automatic bit [NKR_ANTENNAS-1:0] random_sat_mask();
    bit [NKR_ANTENNAS-1:0] mask;
    for (int a = 0; a < NKR_ANTENNAS; a++) mask[a] = next_random() % 3 == 0;
    return mask;
  endfunction

  task automatic slot_start(bit [9:0] sfn, bit [4:0] slot);
    @(negedge clk);
    ing_slot_start = 1'b1;
    ing_slot_sfn   = sfn;
    ing_slot_slot  = slot;
    @(negedge clk);
    ing_slot_start = 1'b0;
    exp_cur_valid  = 1;
    exp_cur_sfn    = sfn;
    exp_cur_slot   = slot;
  endtask

  // Expected effect of a slot start on the model
  function automatic void model_slot_start(bit [9:0] sfn, bit [4:0] slot);
    if (exp_armed && sfn == exp_target_sfn && slot == exp_target_slot) begin
      exp_armed = 0;
      if (legal_set(exp_shadow)) begin
        exp_active = exp_shadow;
        exp_err[NKR_ERR_COMMIT] = 1;
      end else begin
        exp_err[NKR_ERR_CFG_ILLEGAL] = 1;
      end
    end
  endfunction

  // ==========================================================================
  // Checks of the configuration outputs
  // ==========================================================================
  task automatic check_outputs(string when);
    check_value({"cfg_snap ", when}, cfg_snap, snap_of(exp_active));
    check_value({"cfg_gain_ref ", when}, cfg_gain_ref, exp_active[3][3:0]);
    check_value({"cfg_noise_floor ", when}, cfg_noise_floor, exp_active[4][15:0]);
    check_value({"cfg_zf_thresh ", when}, cfg_zf_thresh, exp_active[5][15:0]);
    check_value({"cfg_mmse_thresh ", when}, cfg_mmse_thresh, exp_active[6][15:0]);
    check_value({"cfg_bundle_timeout ", when}, cfg_bundle_timeout, exp_active[8][15:0]);
    check_value({"cfg_child_timeout ", when}, cfg_child_timeout, exp_active[9][15:0]);
    check_value({"cfg_merge_timeout ", when}, cfg_merge_timeout, exp_active[10][15:0]);
    check_value({"cfg_root ", when}, cfg_root, exp_role[0]);
    check_value({"cfg_parent_en ", when}, cfg_parent_en, exp_role[1]);
    check_value({"cfg_child_en ", when}, cfg_child_en, exp_role[3:2]);
    check_value({"cfg_ul_en ", when}, cfg_ul_en, exp_role[8]);
    check_value({"cfg_dl_en ", when}, cfg_dl_en, exp_role[9]);
    for (int slot = 0; slot < NKR_SLOTS; slot++) begin
      check_value($sformatf("schedule table row %0d %s", slot, when),
                  seq_sched_table[slot*28+:28], exp_sched[slot]);
    end
  endtask

  task automatic check_all_registers(string when);
    apb_check(16'h0000, 32'h4E4B_5231, {"ID ", when});
    apb_check(16'h0004, (NKR_PRBS << 16) | (NKR_LAYERS << 8) | NKR_ANTENNAS, {"BUILD ", when});
    apb_check(16'h0008, exp_role, {"ROLE ", when});
    for (int i = 0; i < CFG_REGS; i++) begin
      apb_check(16'h0010 + 4 * i, exp_shadow[i], $sformatf("shadow %0d %s", i, when));
      apb_check(16'h0110 + 4 * i, exp_active[i], $sformatf("active %0d %s", i, when));
    end
    apb_check(16'h003C, {exp_armed, 16'd0, exp_target_slot, exp_target_sfn}, {"COMMIT ", when});
    apb_check(16'h0040, {23'd0, exp_armed, 4'd0, lnk_link_up}, {"STATUS ", when});
    apb_check(16'h0044, exp_err, {"ERR ", when});
    apb_check(16'h0048, exp_irq_en, {"IRQ_EN ", when});
    apb_check(16'h004C, exp_err & exp_irq_en, {"IRQ_STATUS ", when});
    for (int n = 0; n < NKR_CNT_REGS; n++) begin
      apb_check(16'h0080 + 4 * n, exp_cnt[n][31:0], $sformatf("CNT %0d %s", n, when));
    end
    for (int s = 0; s < NKR_SLOTS; s++) begin
      apb_check(16'h0400 + 4 * s, {4'd0, exp_sched[s]}, $sformatf("SCHED %0d %s", s, when));
    end
    for (int a = 0; a < NKR_ANTENNAS; a++) begin
      apb_check(16'h0800 + 4 * a, exp_sat[a], $sformatf("SAT %0d %s", a, when));
      apb_check(16'h0C00 + 4 * a, exp_dl_sat[a], $sformatf("DL_SAT %0d %s", a, when));
    end
    check_outputs(when);
  endtask

  // ==========================================================================
  // Requests that meet
  // ==========================================================================
  // Collision helper: at the bus strobe of the watched address, drive the
  // chosen event in that same cycle.
  int                    collide_mode = 0;
  bit [            15:0] collide_addr;
  bit [   NKR_ERR_W-1:0] collide_err;
  bit [   NKR_CNT_W-1:0] collide_cnt;
  bit [NKR_ANTENNAS-1:0] collide_sat;
  bit                    collide_done = 0;
  bit [             9:0] collide_sfn;
  bit [             4:0] collide_slot;

  initial begin
    forever begin
      @(negedge clk);
      if (collide_mode != 0 && rst_n &&
          (u_dut.seq_bus_wr || u_dut.seq_bus_rd) && u_dut.seq_bus_addr == collide_addr) begin
        case (collide_mode)
          1: begin
            top_err = collide_err;
            exp_err |= collide_err;
          end
          2: top_cnt = collide_cnt;
          3: ing_sat_inc = collide_sat;
          6: dl_sat_inc = collide_sat;
          7: lnk_stale_epoch = 3'b100;
          4: begin
            ing_slot_start = 1'b1;
            ing_slot_sfn   = collide_sfn;
            ing_slot_slot  = collide_slot;
            exp_cur_valid  = 1;
            exp_cur_sfn    = collide_sfn;
            exp_cur_slot   = collide_slot;
          end
          default: begin
            ing_pwr_valid = 1'b1;
          end
        endcase
        collide_mode = 0;
        collide_done = 1;
        @(negedge clk);
        top_err        = '0;
        top_cnt        = '0;
        ing_sat_inc    = '0;
        dl_sat_inc     = '0;
        lnk_stale_epoch = '0;
        ing_slot_start = 1'b0;
        ing_pwr_valid  = 1'b0;
      end
    end
  end

  task automatic wait_collision();
    if (!collide_done) begin
      error("collision strobe never seen");
    end
    collide_done = 0;
    collide_mode = 0;
  endtask

  // ==========================================================================
  // Test phases
  // ==========================================================================
  task automatic test_header();
    string names[$] = '{
        "NKR_REG_ID",
        "NKR_REG_BUILD",
        "NKR_REG_ROLE",
        "NKR_REG_CFG_LAYERS",
        "NKR_REG_CFG_PRB",
        "NKR_REG_CFG_BUNDLE",
        "NKR_REG_CFG_GAIN",
        "NKR_REG_CFG_FLOOR",
        "NKR_REG_CFG_ZF_TH",
        "NKR_REG_CFG_MM_TH",
        "NKR_REG_CFG_ID",
        "NKR_REG_CFG_BTO",
        "NKR_REG_CFG_CTO",
        "NKR_REG_CFG_MTO",
        "NKR_REG_COMMIT",
        "NKR_REG_STATUS",
        "NKR_REG_ERR",
        "NKR_REG_IRQ_EN",
        "NKR_REG_IRQ_STATUS",
        "NKR_REG_PWR_SYM",
        "NKR_REG_PWR_LO",
        "NKR_REG_PWR_HI",
        "NKR_REG_PWR_COUNT",
        "NKR_REG_CNT_BASE",
        "NKR_REG_ACTIVE_OFS",
        "NKR_REG_SCHED_BASE",
        "NKR_REG_SAT_BASE",
        "NKR_REG_DL_SAT_BASE",
        "NKR_REG_PILOT_BASE",
        "NKR_REG_CAL_BASE",
        "NKR_ID_VALUE"
    };
    longint defs[$] = '{
        NKR_REG_ID,
        NKR_REG_BUILD,
        NKR_REG_ROLE,
        NKR_REG_CFG_LAYERS,
        NKR_REG_CFG_PRB,
        NKR_REG_CFG_BUNDLE,
        NKR_REG_CFG_GAIN,
        NKR_REG_CFG_FLOOR,
        NKR_REG_CFG_ZF_TH,
        NKR_REG_CFG_MM_TH,
        NKR_REG_CFG_ID,
        NKR_REG_CFG_BTO,
        NKR_REG_CFG_CTO,
        NKR_REG_CFG_MTO,
        NKR_REG_COMMIT,
        NKR_REG_STATUS,
        NKR_REG_ERR,
        NKR_REG_IRQ_EN,
        NKR_REG_IRQ_STATUS,
        NKR_REG_PWR_SYM,
        NKR_REG_PWR_LO,
        NKR_REG_PWR_HI,
        NKR_REG_PWR_COUNT,
        NKR_REG_CNT_BASE,
        NKR_REG_ACTIVE_OFS,
        NKR_REG_SCHED_BASE,
        NKR_REG_SAT_BASE,
        NKR_REG_DL_SAT_BASE,
        NKR_REG_PILOT_BASE,
        NKR_REG_CAL_BASE,
        NKR_ID_VALUE
    };
    string more_names[$] = '{
        "NKR_ROLE_ROOT",
        "NKR_ROLE_PARENT_EN",
        "NKR_ROLE_CHILD0_EN",
        "NKR_ROLE_CHILD1_EN",
        "NKR_ROLE_UL_EN",
        "NKR_ROLE_DL_EN",
        "NKR_COMMIT_ARM",
        "NKR_CLASS_NONE",
        "NKR_CLASS_DATA",
        "NKR_CLASS_PILOT",
        "NKR_CLASS_DL",
        "NKR_SLOTS",
        "NKR_SYMBOLS",
        "NKR_RST_LAYERS",
        "NKR_RST_PRB_FIRST",
        "NKR_RST_PRB_COUNT",
        "NKR_RST_P",
        "NKR_RST_L",
        "NKR_RST_F",
        "NKR_RST_GAIN_REF",
        "NKR_RST_FLOOR",
        "NKR_RST_ZF_TH",
        "NKR_RST_MM_TH",
        "NKR_RST_TIMEOUT"
    };
    longint more_defs[$] = '{
        NKR_ROLE_ROOT,
        NKR_ROLE_PARENT_EN,
        NKR_ROLE_CHILD0_EN,
        NKR_ROLE_CHILD1_EN,
        NKR_ROLE_UL_EN,
        NKR_ROLE_DL_EN,
        NKR_COMMIT_ARM,
        NKR_CLASS_NONE,
        NKR_CLASS_DATA,
        NKR_CLASS_PILOT,
        NKR_CLASS_DL,
        NKR_SLOTS,
        NKR_SYMBOLS,
        NKR_RST_LAYERS,
        NKR_RST_PRB_FIRST,
        NKR_RST_PRB_COUNT,
        NKR_RST_P,
        NKR_RST_L,
        NKR_RST_F,
        NKR_RST_GAIN_REF,
        NKR_RST_FLOOR,
        NKR_RST_ZF_TH,
        NKR_RST_MM_TH,
        NKR_RST_TIMEOUT
    };
    string err_names[$] = '{
        "FRAMING",
        "IN_SAT",
        "EST_SAT",
        "CFG_ILLEGAL",
        "NO_SLOT",
        "BUNDLE_TO",
        "CHILD_TO",
        "STALE",
        "MERGE_TO",
        "ZF_ILL",
        "MMSE_SING",
        "WEIGHT_SAT",
        "GEN_MISM",
        "LINK_CRC",
        "REPLAY",
        "LINK_DOWN",
        "UL_OVF",
        "FIFO_OVF",
        "DL_SAT",
        "NO_WEIGHTS",
        "COMMIT",
        "CFG_MISM",
        "CFG_LATE",
        "PILOT_UNSET",
        "STALE_EPOCH"
    };
    longint err_defs[$] = '{
        NKR_ERR_FRAMING,
        NKR_ERR_IN_SAT,
        NKR_ERR_EST_SAT,
        NKR_ERR_CFG_ILLEGAL,
        NKR_ERR_NO_SLOT,
        NKR_ERR_BUNDLE_TO,
        NKR_ERR_CHILD_TO,
        NKR_ERR_STALE,
        NKR_ERR_MERGE_TO,
        NKR_ERR_ZF_ILL,
        NKR_ERR_MMSE_SING,
        NKR_ERR_WEIGHT_SAT,
        NKR_ERR_GEN_MISM,
        NKR_ERR_LINK_CRC,
        NKR_ERR_REPLAY,
        NKR_ERR_LINK_DOWN,
        NKR_ERR_UL_OVF,
        NKR_ERR_FIFO_OVF,
        NKR_ERR_DL_SAT,
        NKR_ERR_NO_WEIGHTS,
        NKR_ERR_COMMIT,
        NKR_ERR_CFG_MISM,
        NKR_ERR_CFG_LATE,
        NKR_ERR_PILOT_UNSET,
        NKR_ERR_STALE_EPOCH
    };
    string cnt_names[$] = '{
        "UL_RE_IN",
        "UL_RE_OUT",
        "UL_RE_FLAG",
        "BUNDLE_OK",
        "BUNDLE_BAD",
        "EST_SAT",
        "WEIGHT_SAT",
        "STALE",
        "UL_OVF",
        "CRC",
        "REPLAY",
        "DL_RE_IN",
        "DL_RE_OUT",
        "FRAMING",
        "FIFO_OVF",
        "DL_SAT",
        "STALE_EPOCH",
        "COUNT"
    };
    longint cnt_defs[$] = '{
        NKR_CNT_UL_RE_IN,
        NKR_CNT_UL_RE_OUT,
        NKR_CNT_UL_RE_FLAG,
        NKR_CNT_BUNDLE_OK,
        NKR_CNT_BUNDLE_BAD,
        NKR_CNT_EST_SAT,
        NKR_CNT_WEIGHT_SAT,
        NKR_CNT_STALE,
        NKR_CNT_UL_OVF,
        NKR_CNT_CRC,
        NKR_CNT_REPLAY,
        NKR_CNT_DL_RE_IN,
        NKR_CNT_DL_RE_OUT,
        NKR_CNT_FRAMING,
        NKR_CNT_FIFO_OVF,
        NKR_CNT_DL_SAT,
        NKR_CNT_STALE_EPOCH,
        NKR_CNT_REGS
    };

    foreach (names[i]) check_value({"header ", names[i]}, nkr_regs_value(names[i]), defs[i]);
    foreach (more_names[i]) begin
      check_value({"header ", more_names[i]}, nkr_regs_value(more_names[i]), more_defs[i]);
    end
    foreach (err_names[i]) begin
      check_value({"header NKR_ERR_", err_names[i]}, nkr_regs_value({"NKR_ERR_", err_names[i]}),
                  err_defs[i]);
    end
    foreach (cnt_names[i]) begin
      check_value({"header NKR_CNT_", cnt_names[i]}, nkr_regs_value({"NKR_CNT_", cnt_names[i]}),
                  cnt_defs[i]);
    end
    check_value("header NKR_RST_BTO", nkr_regs_value("NKR_RST_BTO"), cfg_reset_values[8]);
    check_value("header unknown name", nkr_regs_value("NKR_NOT_A_NAME"), -1);
    check_value("header bundle fields", nkr_regs_bundle(4, 2, 1, 6), 32'h0601_0204);
    check_value("header PRB fields", nkr_regs_prb(17, 100), 32'h0064_0011);
    check_value("header COMMIT fields", nkr_regs_commit(1023, 19, 1), 32'h8000_4FFF);

    // Estimate scale rule at the edges of each F, sums of 1,000 samples
    check_value("F at -6 dBFS", nkr_regs_scale(0, 32'd268_400_000, 1), 1);
    check_value("F just above 2^26", nkr_regs_scale(15, 32'hA000_03E8, 1000), 1);
    check_value("F at 2^26", nkr_regs_scale(15, 32'hA000_0000, 1000), 2);
    check_value("F at 2^24", nkr_regs_scale(3, 32'hE800_0000, 1000), 3);
    check_value("F at 2^22", nkr_regs_scale(0, 32'hFA00_0000, 1000), 4);
    check_value("F at 2^20", nkr_regs_scale(0, 32'h3E80_0000, 1000), 5);
    check_value("F just above 2^18", nkr_regs_scale(0, 32'h0FA0_0001, 1000), 5);
    check_value("F at 2^18", nkr_regs_scale(0, 32'h0FA0_0000, 1000), 6);
    check_value("F at -42 dBFS", nkr_regs_scale(0, 32'd68_000, 1), 6);
    check_value("F of an empty symbol", nkr_regs_scale(0, 0, 0), 6);
  endtask

  // Reset values, read and write of every register, unused bits, RO and
  // unmapped addresses
  task automatic test_registers();
    bit [31:0] value;
    check_all_registers("after reset");

    // Shadowed set, ROLE, IRQ_EN and schedule with all ones, then random
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < CFG_REGS; i++) begin
        value = (round == 0) ? 32'hFFFF_FFFF : next_random();
        apb_write(16'h0010 + 4 * i, value);
        exp_shadow[i] = value & cfg_masks[i];
      end
      value = (round == 0) ? 32'hFFFF_FFFF : next_random();
      apb_write(16'h0008, value);
      exp_role = value & 32'h0000_030F;
      value = (round == 0) ? 32'hFFFF_FFFF : next_random();
      apb_write(16'h0048, value);
      exp_irq_en = value & ERR_ALL;
      for (int s = 0; s < NKR_SLOTS; s++) begin
        value = (round == 0) ? 32'hFFFF_FFFF : next_random();
        apb_write(16'h0400 + 4 * s, value);
        exp_sched[s] = value[27:0];
      end
      check_all_registers($sformatf("after write round %0d", round));
    end

    // Read-only registers ignore writes without an error
    apb_write(16'h0000, 32'h1234_5678);
    apb_write(16'h0004, 32'h1234_5678);
    apb_write(16'h0040, 32'hFFFF_FFFF);
    apb_write(16'h004C, 32'hFFFF_FFFF);
    apb_write(16'h0050, 32'hFFFF_FFFF);
    apb_write(16'h0054, 32'hFFFF_FFFF);
    apb_write(16'h0058, 32'hFFFF_FFFF);
    apb_write(16'h005C, 32'hFFFF_FFFF);
    for (int i = 0; i < CFG_REGS; i++) apb_write(16'h0110 + 4 * i, 32'hFFFF_FFFF);
    check_all_registers("after writes to read-only registers");

    // Unmapped and unaligned addresses
    for (int i = 0; i < 200; i++) begin
      bit [15:0] address;
      case (pick(
          4
      ))
        0: address = 16'(pick(32'h200));
        1: address = 16'(32'h0400 + pick(32'h600));
        2: address = 16'(32'h8000 + pick(32'h8000));
        default: address = 16'(next_random());
      endcase
      if (address >= 16'h4000 && address < 16'h8000) address = address ^ 16'h0001;
      if (!mapped(address)) begin
        if (pick(2) == 0) begin
          apb_read(address, value, 1);
        end else begin
          apb_write(address, next_random(), 1);
        end
      end
    end
    check_all_registers("after unmapped accesses");
  endtask

  // Lookup that ing makes on the table bus
  function automatic bit [1:0] table_class(int slot, int symbol);
    if (slot >= NKR_SLOTS || symbol >= NKR_SYMBOLS) return NKR_CLASS_NONE;
    return seq_sched_table[(slot*NKR_SYMBOLS+symbol)*NKR_CLASS_W+:NKR_CLASS_W];
  endfunction

  // Schedule table bus, row by row and through the lookup
  task automatic test_schedule();
    for (int s = 0; s < NKR_SLOTS; s++) begin
      bit [27:0] row;
      for (int y = 0; y < NKR_SYMBOLS; y++) row[2*y+:2] = 2'(pick(4));
      apb_write(16'h0400 + 4 * s, {4'hF, row});
      exp_sched[s] = row;
      @(negedge clk);
      check_value($sformatf("row %0d after its write", s), seq_sched_table[s*28+:28], row);
    end
    for (int slot = 0; slot < 32; slot++) begin
      for (int symbol = 0; symbol < 16; symbol++) begin
        bit [1:0] expected;
        expected = (slot < NKR_SLOTS && symbol < NKR_SYMBOLS) ? exp_sched[slot][2*symbol+:2] : 2'd0;
        check_value($sformatf("class of slot %0d symbol %0d", slot, symbol), table_class(
                    slot, symbol), expected);
      end
    end
  endtask

  // Sticky errors, write one to clear, interrupt
  task automatic test_errors();
    bit [31:0] clear;
    exp_irq_en = next_random() & ERR_ALL;
    apb_write(16'h0048, exp_irq_en);
    for (int round = 0; round < 20; round++) begin
      pulse_events(next_random() & next_random(), '0, '0);
      repeat (3) @(posedge clk);
      check_value("irq", irq, |(exp_err & exp_irq_en));
      apb_check(16'h0044, exp_err, "ERR");
      apb_check(16'h004C, exp_err & exp_irq_en, "IRQ_STATUS");
      clear = next_random();
      apb_write(16'h0044, clear);
      exp_err &= ~clear;
      apb_check(16'h0044, exp_err, "ERR after clear");
      repeat (3) @(posedge clk);
      check_value("irq after clear", irq, |(exp_err & exp_irq_en));
      if (pick(4) == 0) begin
        exp_irq_en = next_random() & ERR_ALL;
        apb_write(16'h0048, exp_irq_en);
      end
    end

    // Bits above the last error are not stored
    pulse_events(32'hFFC0_0000, '0, '0);
    apb_check(16'h0044, exp_err, "ERR with unused bits pulsed");
  endtask

  // Counters: random events, order-free reads during increments, clear
  task automatic test_counters();
    bit     [31:0] value;
    bit            stop = 0;
    longint        count_before;

    // Random events for a while
    for (int i = 0; i < 400; i++) begin
      pulse_events('0, 16'(next_random()), random_sat_mask());
    end
    check_all_registers("after random events");

    // A read during increments returns the count before or after them
    fork
      begin
        for (int i = 0; i < 300; i++) pulse_events('0, 16'h0001, '0);
        stop = 1;
      end
      begin
        while (!stop) begin
          count_before = exp_cnt[0];
          apb_read(16'h0080, value);
          if (value < count_before || value > exp_cnt[0]) begin
            error($sformatf("CNT 0 read %0d outside [%0d, %0d]", value, count_before, exp_cnt[0]));
          end
        end
      end
    join

    // Clear by any write
    for (int n = 0; n < NKR_CNT_REGS; n++) begin
      apb_write(16'h0080 + 4 * n, next_random());
      exp_cnt[n] = 0;
    end
    for (int a = 0; a < NKR_ANTENNAS; a++) begin
      apb_write(16'h0800 + 4 * a, next_random());
      exp_sat[a] = 0;
      apb_write(16'h0C00 + 4 * a, next_random());
      exp_dl_sat[a] = 0;
    end
    check_all_registers("after clears");
  endtask

  // Saturation of both counter kinds
  task automatic test_saturation();
    int antenna = pick(NKR_ANTENNAS);
    int counter = pick(NKR_CNT_W);

    // Every pulse of a saturation counter is driven; it stops at 65535.
    @(negedge clk);
    ing_sat_inc[antenna] = 1'b1;
    repeat (65540) @(negedge clk);
    ing_sat_inc[antenna] = 1'b0;
    exp_sat[antenna] = 16'hFFFF;
    apb_check(16'h0800 + 4 * antenna, 32'h0000_FFFF, "saturated SAT counter");
    @(negedge clk);
    dl_sat_inc[antenna] = 1'b1;
    repeat (65540) @(negedge clk);
    dl_sat_inc[antenna] = 1'b0;
    exp_dl_sat[antenna] = 16'hFFFF;
    apb_check(16'h0C00 + 4 * antenna, 32'h0000_FFFF, "saturated DL_SAT counter");
    apb_check(16'h0800 + 4 * antenna, 32'h0000_FFFF, "SAT counter beside a DL_SAT counter");

    // The 32-bit counter is preloaded near its limit with a force, because
    // four billion events do not fit in a unit test.
    case (counter)
      0: force u_dut.u_stat.g_cnt[0].count_q = 32'hFFFF_FFFC;
      1: force u_dut.u_stat.g_cnt[1].count_q = 32'hFFFF_FFFC;
      2: force u_dut.u_stat.g_cnt[2].count_q = 32'hFFFF_FFFC;
      3: force u_dut.u_stat.g_cnt[3].count_q = 32'hFFFF_FFFC;
      4: force u_dut.u_stat.g_cnt[4].count_q = 32'hFFFF_FFFC;
      5: force u_dut.u_stat.g_cnt[5].count_q = 32'hFFFF_FFFC;
      6: force u_dut.u_stat.g_cnt[6].count_q = 32'hFFFF_FFFC;
      7: force u_dut.u_stat.g_cnt[7].count_q = 32'hFFFF_FFFC;
      8: force u_dut.u_stat.g_cnt[8].count_q = 32'hFFFF_FFFC;
      9: force u_dut.u_stat.g_cnt[9].count_q = 32'hFFFF_FFFC;
      10: force u_dut.u_stat.g_cnt[10].count_q = 32'hFFFF_FFFC;
      11: force u_dut.u_stat.g_cnt[11].count_q = 32'hFFFF_FFFC;
      12: force u_dut.u_stat.g_cnt[12].count_q = 32'hFFFF_FFFC;
      13: force u_dut.u_stat.g_cnt[13].count_q = 32'hFFFF_FFFC;
      14: force u_dut.u_stat.g_cnt[14].count_q = 32'hFFFF_FFFC;
      default: force u_dut.u_stat.g_cnt[15].count_q = 32'hFFFF_FFFC;
    endcase
    @(negedge clk);
    case (counter)
      0: release u_dut.u_stat.g_cnt[0].count_q;
      1: release u_dut.u_stat.g_cnt[1].count_q;
      2: release u_dut.u_stat.g_cnt[2].count_q;
      3: release u_dut.u_stat.g_cnt[3].count_q;
      4: release u_dut.u_stat.g_cnt[4].count_q;
      5: release u_dut.u_stat.g_cnt[5].count_q;
      6: release u_dut.u_stat.g_cnt[6].count_q;
      7: release u_dut.u_stat.g_cnt[7].count_q;
      8: release u_dut.u_stat.g_cnt[8].count_q;
      9: release u_dut.u_stat.g_cnt[9].count_q;
      10: release u_dut.u_stat.g_cnt[10].count_q;
      11: release u_dut.u_stat.g_cnt[11].count_q;
      12: release u_dut.u_stat.g_cnt[12].count_q;
      13: release u_dut.u_stat.g_cnt[13].count_q;
      14: release u_dut.u_stat.g_cnt[14].count_q;
      default: release u_dut.u_stat.g_cnt[15].count_q;
    endcase
    exp_cnt[counter] = 32'hFFFF_FFFC;
    apb_check(16'h0080 + 4 * counter, 32'hFFFF_FFFC, "preloaded counter");
    for (int i = 0; i < 8; i++) pulse_events('0, 16'(1 << counter), '0);
    apb_check(16'h0080 + 4 * counter, 32'hFFFF_FFFF, "saturated counter");
    apb_write(16'h0080 + 4 * counter, 0);
    exp_cnt[counter] = 0;
    apb_write(16'h0800 + 4 * antenna, 0);
    exp_sat[antenna] = 0;
    apb_write(16'h0C00 + 4 * antenna, 0);
    exp_dl_sat[antenna] = 0;
    apb_check(16'h0080 + 4 * counter, 0, "counter cleared after saturation");
  endtask

  // Requests that meet: an event in the cycle of its clearing write
  task automatic test_collisions();
    bit [31:0] value;
    int bit_index = pick(ERR_BITS);
    int counter = pick(NKR_CNT_W);
    int antenna = pick(NKR_ANTENNAS);

    // ERR clear meets its error: the bit stays set
    pulse_events(32'(1) << bit_index, '0, '0);
    collide_mode = 1;
    collide_err  = 32'(1) << bit_index;
    collide_addr = 16'h0044;
    apb_write(16'h0044, 32'(1) << bit_index);
    wait_collision();
    apb_check(16'h0044, exp_err, "ERR bit pulsed in its clearing cycle");
    check_value("ERR bit stays set", exp_err[bit_index], 1);

    // Counter clear meets an event: the count is one
    for (int i = 0; i < 5; i++) pulse_events('0, 16'(1 << counter), '0);
    collide_mode = 2;
    collide_cnt  = 16'(1 << counter);
    collide_addr = 16'h0080 + 16'(4 * counter);
    apb_write(16'h0080 + 16'(4 * counter), 0);
    wait_collision();
    exp_cnt[counter] = 1;
    apb_check(16'h0080 + 4 * counter, 1, "counter cleared in an event cycle");

    collide_mode = 3;
    collide_sat  = NKR_ANTENNAS'(1) << antenna;
    collide_addr = 16'h0800 + 16'(4 * antenna);
    apb_write(16'h0800 + 16'(4 * antenna), 0);
    wait_collision();
    exp_sat[antenna] = 1;
    apb_check(16'h0800 + 4 * antenna, 1, "SAT counter cleared in an event cycle");

    collide_mode = 6;
    collide_addr = 16'h0C00 + 16'(4 * antenna);
    apb_write(16'h0C00 + 16'(4 * antenna), 0);
    wait_collision();
    exp_dl_sat[antenna] = 1;
    apb_check(16'h0C00 + 4 * antenna, 1, "DL_SAT counter cleared in an event cycle");

    // The stale-epoch counter has seq as its source
    for (int i = 0; i < 3; i++) pulse_events(32'd1 << NKR_ERR_STALE_EPOCH, '0, '0);
    collide_mode = 7;
    collide_addr = 16'h0080 + 16'(4 * NKR_CNT_STALE_EPOCH);
    apb_write(16'h0080 + 16'(4 * NKR_CNT_STALE_EPOCH), 0);
    wait_collision();
    exp_cnt[NKR_CNT_STALE_EPOCH] = 1;
    exp_err[NKR_ERR_STALE_EPOCH] = 1;
    apb_check(16'h0080 + 4 * NKR_CNT_STALE_EPOCH, 1, "STALE_EPOCH cleared in an event cycle");
    apb_check(16'h0044, exp_err, "ERR after stale-epoch pulses");
    value = 0;
  endtask


  // Power meter: a PWR_SYM read latches a consistent set
  bit [47:0] pwr_sum_of[bit [18:0]];
  bit [31:0] pwr_count_of[bit [18:0]];
  bit [18:0] pwr_next_tag = 19'd1;

  task automatic pwr_update();
    @(negedge clk);
    ing_pwr_valid = 1'b1;
    ing_pwr_tag = pwr_next_tag;
    ing_pwr_sum = {next_random(), next_random()};
    ing_pwr_count = next_random();
    pwr_sum_of[pwr_next_tag] = ing_pwr_sum;
    pwr_count_of[pwr_next_tag] = ing_pwr_count;
    pwr_next_tag++;
    @(negedge clk);
    ing_pwr_valid = 1'b0;
  endtask

  task automatic pwr_check(string when);
    bit [31:0] tag;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] count;
    apb_read(16'h0050, tag);
    apb_read(16'h0054, low);
    apb_read(16'h0058, high);
    apb_read(16'h005C, count);
    if (!pwr_sum_of.exists(tag[18:0])) begin
      error($sformatf("PWR_SYM %0d was never measured (%s)", tag, when));
    end else begin
      check_value({"PWR_LO ", when}, low, pwr_sum_of[tag[18:0]][31:0]);
      check_value({"PWR_HI ", when}, high, pwr_sum_of[tag[18:0]][47:32]);
      check_value({"PWR_COUNT ", when}, count, pwr_count_of[tag[18:0]]);
    end
  endtask

  task automatic test_power();
    bit stop = 0;
    pwr_sum_of[0]   = 0;
    pwr_count_of[0] = 0;
    pwr_check("after reset");
    for (int i = 0; i < 20; i++) begin
      pwr_update();
      pwr_check("after an update");
    end

    // Updates while the meter is read, unrelated in time
    fork
      begin
        for (int i = 0; i < 200; i++) begin
          pwr_update();
          repeat (pick(20)) @(negedge clk);
        end
        stop = 1;
      end
      begin
        while (!stop) pwr_check("during updates");
      end
    join

    // An update in the cycle of the PWR_SYM read
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      ing_pwr_tag = pwr_next_tag;
      ing_pwr_sum = {next_random(), next_random()};
      ing_pwr_count = next_random();
      pwr_sum_of[pwr_next_tag] = ing_pwr_sum;
      pwr_count_of[pwr_next_tag] = ing_pwr_count;
      pwr_next_tag++;
      collide_mode = 5;
      collide_addr = 16'h0050;
      pwr_check("update in the latching cycle");
      wait_collision();
    end
  endtask

  // Configuration commit
  task automatic write_set(bit [31:0] set[CFG_REGS]);
    int order[CFG_REGS];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      apb_write(16'h0010 + 4 * order[i], set[order[i]]);
      exp_shadow[order[i]] = set[order[i]] & cfg_masks[order[i]];
    end
  endtask

  int illegal_kind = 0;

  function automatic void random_set(output bit [31:0] set[CFG_REGS], input bit legal);
    int k;
    int first;
    int count;
    int p;
    int l;
    int f;
    int p_values[3] = '{1, 2, 4};
    p = p_values[pick(3)];
    l = pick(2) ? 4 : 2;
    f = 1 + pick(6);
    count = 1 + pick(NKR_PRBS);
    if (count / p > NKR_PRBS / 2) count = p * (NKR_PRBS / 2);
    first = pick(NKR_PRBS - count + 1);
    k = 1 + pick(NKR_LAYERS);
    if (k > 12 * ((p < count) ? p : count)) k = 12 * ((p < count) ? p : count);
    if (!legal) begin
      illegal_kind = (illegal_kind + 1) % 9;
      case (illegal_kind)
        0: k = 0;
        1: k = NKR_LAYERS + 1 + pick(31 - NKR_LAYERS);
        2: begin
          count = 1;
          p = 1;
          k = 13 + pick(NKR_LAYERS > 13 ? NKR_LAYERS - 12 : 1);
          first = 0;
        end
        3: l = (pick(2) == 0) ? 1 + 2 * pick(4) : 0;
        4: p = (pick(2) == 0) ? 3 : 5 + pick(3);
        5: f = (pick(2) == 0) ? 0 : 7;
        6: count = 0;
        7: first = NKR_PRBS - count + 1 + pick(511 - NKR_PRBS);
        default: begin
          p = 1;
          count = NKR_PRBS / 2 + 1 + pick(NKR_PRBS - NKR_PRBS / 2);
          first = 0;
        end
      endcase
    end
    set[0] = k;
    set[1] = nkr_regs_prb(first, count);
    set[2] = nkr_regs_bundle(p, l, pick(2), f);
    set[3] = pick(16);
    for (int i = 4; i < CFG_REGS; i++) set[i] = next_random() & cfg_masks[i];
  endfunction

  // A target equal to the slot in progress is refused with CFG_LATE
  task automatic arm(bit [9:0] sfn, bit [4:0] slot, bit armed = 1);
    bit late = armed && exp_cur_valid && sfn == exp_cur_sfn && slot == exp_cur_slot;
    apb_write(16'h003C, nkr_regs_commit(sfn, slot, armed) | (next_random() & 32'h7FFF_8000));
    exp_target_sfn  = sfn;
    exp_target_slot = slot;
    exp_armed       = armed && !late;
    if (late) exp_err[NKR_ERR_CFG_LATE] = 1;
  endtask

  task automatic test_commit();
    bit [31:0] set[CFG_REGS];
    bit [9:0] sfn;
    bit [4:0] slot;
    int legal_count = 0;

    for (int round = 0; round < 40; round++) begin
      bit legal = round % 2 == 0;
      random_set(set, legal);
      write_set(set);
      if (legal_set(exp_shadow) != legal) begin
        error($sformatf("testbench set builder: legal %0d", legal));
      end
      legal_count += legal;
      sfn  = 10'(pick(1024));
      slot = 5'(pick(NKR_SLOTS));
      if (exp_cur_valid && sfn == exp_cur_sfn && slot == exp_cur_slot) slot = 5'((slot + 1) % 20);
      arm(sfn, slot);
      apb_check(16'h0040, {23'd0, 1'b1, 4'd0, lnk_link_up}, "STATUS armed");

      // Slot starts that do not match leave the active set alone
      repeat (1 + pick(
          3
      )) begin
        bit [9:0] other_sfn = sfn;
        bit [4:0] other_slot = slot;
        if (pick(2)) other_sfn = sfn + 10'(1 + pick(1023));
        else other_slot = 5'((slot + 1 + pick(NKR_SLOTS - 1)) % NKR_SLOTS);
        slot_start(other_sfn, other_slot);
        model_slot_start(other_sfn, other_slot);
        check_outputs("after a slot start off the target");
      end

      // The matching slot start
      slot_start(sfn, slot);
      model_slot_start(sfn, slot);
      check_outputs("in the cycle after the commit");
      check_all_registers($sformatf("after commit round %0d", round));

      // A second start of the same slot does nothing once disarmed
      slot_start(sfn, slot);
      check_outputs("after a repeated slot start");
      apb_write(16'h0044, exp_err);
      exp_err = 0;
    end
    if (legal_count == 0) error("no legal commit was tried");

    // Unarmed target: no commit
    random_set(set, 1);
    write_set(set);
    arm(10'd5, 5'd3, 0);
    slot_start(10'd5, 5'd3);
    model_slot_start(10'd5, 5'd3);
    check_all_registers("after an unarmed target");

    // Shadow write in the commit cycle: it lands after the copy
    random_set(set, 1);
    write_set(set);
    arm(10'd77, 5'd9);
    collide_mode = 4;
    collide_sfn  = 10'd77;
    collide_slot = 5'd9;
    collide_addr = 16'h0010;
    apb_write(16'h0010, 32'd1);
    wait_collision();
    model_slot_start(10'd77, 5'd9);
    exp_shadow[0] = 1;
    check_all_registers("after a shadow write in the commit cycle");
    check_value("committed K is the value before the write", cfg_snap[4:0], set[0][4:0]);

    // COMMIT write in the commit cycle: the new value arms a new commit
    arm(10'd300, 5'd1);
    collide_mode = 4;
    collide_sfn  = 10'd300;
    collide_slot = 5'd1;
    collide_addr = 16'h003C;
    apb_write(16'h003C, nkr_regs_commit(301, 2, 1));
    wait_collision();
    model_slot_start(10'd300, 5'd1);
    exp_target_sfn = 301;
    exp_target_slot = 2;
    exp_armed = 1;
    check_all_registers("after a COMMIT write in the commit cycle");
    slot_start(10'd301, 5'd2);
    model_slot_start(10'd301, 5'd2);
    check_all_registers("after the re-armed commit");
    apb_write(16'h0044, exp_err);
    exp_err = 0;

    // Target equal to the slot in progress: refused, nothing is armed
    random_set(set, 1);
    write_set(set);
    arm(10'd301, 5'd2);
    if (exp_armed || !exp_err[NKR_ERR_CFG_LATE]) error("testbench: late target not modelled");
    check_all_registers("after a late COMMIT write");
    slot_start(10'd301, 5'd3);
    model_slot_start(10'd301, 5'd3);
    slot_start(10'd301, 5'd2);
    model_slot_start(10'd301, 5'd2);
    check_all_registers("after the late target came round");

    // The next target after a late write arms and commits as before
    arm(10'd302, 5'd0);
    slot_start(10'd302, 5'd0);
    model_slot_start(10'd302, 5'd0);
    check_all_registers("after a commit that follows a late write");
    apb_write(16'h0044, exp_err);
    exp_err = 0;

    // COMMIT write in the cycle of its own target's slot start: late
    random_set(set, 1);
    write_set(set);
    collide_mode = 4;
    collide_sfn  = 10'd400;
    collide_slot = 5'd7;
    collide_addr = 16'h003C;
    apb_write(16'h003C, nkr_regs_commit(400, 7, 1));
    wait_collision();
    exp_target_sfn  = 10'd400;
    exp_target_slot = 5'd7;
    exp_armed       = 0;
    exp_err[NKR_ERR_CFG_LATE] = 1;
    check_all_registers("after a COMMIT write in its own slot start");
    apb_write(16'h0044, exp_err);
    exp_err = 0;
  endtask

  // Pilot and calibration tables
  task automatic test_tables();
    bit [31:0] value;
    for (int i = 0; i < 300; i++) begin
      int k = (i < 8) ? ((i < 4) ? i : 4095 - i) : pick(4096);
      if (pick(2) || !exp_pilot_known[k]) begin
        value = next_random();
        apb_write(16'h4000 + 16'(4 * k), value);
        exp_pilot[k] = value;
        exp_pilot_known[k] = 1;
      end else begin
        apb_check(16'h4000 + 16'(4 * k), exp_pilot[k], $sformatf("PILOT %0d", k));
      end
    end
    foreach (exp_pilot_known[k]) begin
      if (exp_pilot_known[k])
        check_value($sformatf("che table entry %0d", k), che_mem[k], exp_pilot[k]);
    end

    // Calibration with the release tie-off: PSLVERR
    for (int a = 0; a < 4; a++) begin
      apb_write(16'h8000 + 16'(4 * pick(NKR_ANTENNAS)), next_random(), 1);
      apb_read(16'h8000 + 16'(4 * pick(NKR_ANTENNAS)), value, 1);
    end

    // Calibration with a present downlink unit
    cal_present = 1;
    for (int a = 0; a < NKR_ANTENNAS; a++) begin
      apb_write(16'h8000 + 16'(4 * a), 32'hCA00_0000 | a);
    end
    for (int a = 0; a < NKR_ANTENNAS; a++) begin
      apb_check(16'h8000 + 16'(4 * a), 32'hCA00_0000 | a, "CAL with the unit present");
    end
    cal_present = 0;
  endtask

  task automatic test_status();
    for (int i = 0; i < 16; i++) begin
      @(negedge clk);
      lnk_link_up = 4'(i);
      apb_check(16'h0040, {23'd0, exp_armed, 4'd0, 4'(i)}, "STATUS link bits");
    end
    lnk_link_up = 4'b0101;
  endtask

  // ==========================================================================
  // Resets
  // ==========================================================================
  task automatic test_core_reset();
    bit [31:0] rdata;
    bit slverr;
    bit aborted;
    bit [31:0] set[CFG_REGS];

    // Core state away from reset
    random_set(set, 1);
    write_set(set);
    apb_write(16'h0008, 32'h0000_0305);
    exp_role = 32'h0000_0305;
    pulse_events(32'h0000_0F0F, 16'hFFFF, '1);

    // A pilot access is held in che, then the core resets under it
    che_stall = 1;
    fork
      begin
        apb_xfer(1, 16'h4000 + 16'(4 * 17), 32'h1357_9BDF, rdata, slverr, aborted);
        check_value("transfer cut by a core reset ends", aborted, 0);
        check_value("transfer cut by a core reset gets PSLVERR", slverr, 1);
      end
      begin
        wait (seq_pil_req);
        repeat (5) @(posedge clk);
        core_rst_raw_n = 1'b0;
      end
    join
    che_stall = 0;
    model_reset();
    lnk_link_up = 4'b0101;

    // Transfers during the core reset
    repeat (3) begin
      apb_read(16'h0000, rdata, 1);
      apb_write(16'h0008, 32'hFFFF_FFFF, 1);
      apb_read(16'h4000, rdata, 1);
    end
    check_value("cfg_root held in reset", cfg_root, 0);

    // First transfer in the first pclk cycle after the core reset ends
    @(negedge clk);
    core_rst_raw_n = 1'b1;
    @(posedge rst_n);
    apb_xfer(0, 16'h0000, 0, rdata, slverr, aborted);
    check_value("first read after the core reset, PSLVERR", slverr, 0);
    check_value("first read after the core reset, ID", rdata, 32'h4E4B_5231);
    check_all_registers("after a core reset");

    // First pilot table access after a core reset, within the same bound
    che_max_delay = 2;
    core_rst_raw_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    core_rst_raw_n = 1'b1;
    @(posedge rst_n);
    apb_xfer(1, 16'h4000 + 16'(4 * 29), 32'h0246_8ACE, rdata, slverr, aborted);
    check_value("first pilot write after the core reset, PSLVERR", slverr, 0);
    che_max_delay = 6;
    model_reset();
    lnk_link_up = 4'b0101;

    // A transfer racing the start of a core reset completes either way
    repeat (4) begin
      fork
        begin
          apb_xfer(1, 16'h0008, 32'h0000_0101, rdata, slverr, aborted);
        end
        begin
          repeat (pick(30)) @(posedge clk);
          core_rst_raw_n = 1'b0;
        end
      join
      repeat (10) @(posedge clk);
      core_rst_raw_n = 1'b1;
      @(posedge rst_n);
      repeat (3) @(posedge clk);
    end
    model_reset();
    lnk_link_up = 4'b0101;
    check_all_registers("after racing core resets");
  endtask

  // ==========================================================================
  // Core reset at each phase of a transfer
  // ==========================================================================
  // The expected answers follow the interface datasheet, section 7. A
  // transfer that rst_n meets after its setup phase ends with PSLVERR when
  // rst_n fell RESET_SEEN_PCLK pclk cycles or more before PREADY. One whose
  // setup phase falls in a core reset ends with PSLVERR unless the reset ends
  // within one pclk cycle, the core counting as in reset up to one clk cycle
  // past the release. A transfer set up after the release is served normally
  // within the bound. A reset that starts before the bridge has seen the core
  // up again after the previous one, and that spans no pclk edge, may go
  // unseen, so a transfer waiting for the core is then served after it.
  localparam int RESET_STEPS = 10;
  localparam int RESET_SEEN_PCLK = 3;
  localparam int RESET_LONG_CLK = 30;
  localparam realtime CLK_PERIOD = 2.035ns;

  localparam int PH_IDLE = 0;
  localparam int PH_SETUP = 1;
  localparam int PH_WAIT = 2;
  localparam int PH_REQUEST = 3;
  localparam int PH_HELD = 4;
  localparam int PH_ACK = 5;
  localparam int PH_DONE = 6;
  localparam int PH_DRAIN = 7;
  localparam int PHASES = 8;

  localparam int OUT_NORMAL = 0;
  localparam int OUT_ERROR = 1;
  localparam int OUT_EITHER = 2;

  // Edges of the core reset, and the last pclk edge that found the core in
  // reset
  realtime rst_fall_time;
  realtime rst_rise_time;
  realtime rst_prev_fall_time;
  realtime rst_prev_rise_time;
  realtime rst_pclk_edge_time;
  logic    rst_late_q;

  initial begin
    rst_fall_time = 0;
    rst_prev_fall_time = 0;
    forever begin
      @(negedge rst_n);
      rst_prev_fall_time = rst_fall_time;
      rst_prev_rise_time = rst_rise_time;
      rst_fall_time      = $realtime;
    end
  end

  initial begin
    rst_rise_time = 0;
    rst_prev_rise_time = 0;
    forever begin
      @(posedge rst_n);
      rst_rise_time = $realtime;
    end
  end

  always @(posedge clk) rst_late_q <= rst_n;

  initial begin
    rst_pclk_edge_time = 0;
    forever begin
      @(posedge pclk);
      if (!rst_n || !rst_late_q) rst_pclk_edge_time = $realtime;
    end
  end

  function automatic int reset_outcome(realtime setup, realtime done, realtime fall, realtime rise,
                                       bit merge);
    realtime tol = 0.01ns;
    if (fall > done + tol) return OUT_NORMAL;
    if (fall > setup + tol) begin
      if (fall > done - RESET_SEEN_PCLK * pclk_period - tol || merge) return OUT_EITHER;
      return OUT_ERROR;
    end
    if (fall > setup - tol) return OUT_EITHER;
    if (rise < setup - tol) return OUT_NORMAL;
    if (rise + CLK_PERIOD > setup + pclk_period + tol) return OUT_ERROR;
    return OUT_EITHER;
  endfunction

  // The bridge has seen the core up again at most 3 pclk plus 3 clk cycles
  // after a release, and 6 pclk plus 4 clk cycles after the fall of a reset
  // that it saw only after the release.
  function automatic realtime core_up_seen_by(realtime fall, realtime rise);
    realtime after_release = rise + 3 * pclk_period + 3 * CLK_PERIOD;
    realtime after_fall = fall + 6 * pclk_period + 4 * CLK_PERIOD;
    return ((after_release > after_fall) ? after_release : after_fall) + 0.01ns;
  endfunction

  task automatic core_reset_pulse(bit short_reset);
    core_rst_raw_n = 1'b0;
    if (short_reset) #(0.1ns);
    else repeat (RESET_LONG_CLK) @(posedge clk);
    core_rst_raw_n = 1'b1;
  endtask

  int      reset_outcomes       [3];
  realtime reset_short_max = 0;
  realtime reset_short_min = 1s;
  realtime reset_first_max = 0;

  // A sweep offset of zero is a delay of zero
  /* verilator lint_off ZERODLY */
  task automatic reset_case(int phase, bit write, int step, bit short_reset, string name);
    realtime        offset = step * pclk_period / RESET_STEPS;
    bit      [15:0] address = (phase == PH_HELD) ? 16'h4000 + 16'(4 * (40 + step)) : 16'h0048;
    bit      [31:0] old_value = 32'd0;
    bit      [31:0] wdata;
    bit      [31:0] value;
    bit      [31:0] rdata = 32'd0;
    bit             slverr = 1'b0;
    bit             aborted;
    bit             merge = 1'b0;
    bit             write_after_release;
    int             allowed = OUT_NORMAL;
    realtime        setup;
    realtime        done;

    // Known contents before the reset
    if (phase == PH_HELD) begin
      old_value = che_mem[address[13:2]];
      wdata     = ~old_value;
      che_stall = 1;
    end else begin
      if (phase != PH_WAIT) begin
        old_value = (next_random() & ERR_ALL & ~32'd2) | 32'd1;
        apb_write(address, old_value);
      end
      wdata = ~old_value & ERR_ALL;
    end

    // The transfer and the reset
    if (phase == PH_IDLE) begin
      repeat (2) @(posedge pclk);
      #(offset);
      core_reset_pulse(short_reset);
    end else begin
      if (phase == PH_WAIT) begin
        core_reset_pulse(0);
        @(posedge rst_n);
        model_reset();
      end
      fork
        apb_xfer(write, address, wdata, rdata, slverr, aborted);
        begin
          case (phase)
            PH_SETUP: begin
              @(posedge psel);
              #(pclk_period / 2);
            end
            PH_WAIT: begin
              @(posedge psel);
              @(posedge pclk);
            end
            PH_REQUEST: @(posedge u_dut.seq_req_p);
            PH_HELD: @(posedge seq_pil_req);
            PH_ACK: @(posedge u_dut.seq_ack_c);
            PH_DONE: @(posedge pready);
            default: begin
              @(posedge pready);
              @(posedge pclk);
            end
          endcase
          #(offset);
          core_reset_pulse(short_reset);
        end
      join
      setup = apb_setup_time;
      done  = apb_done_time;
    end
    if (rst_n !== 1'b1) @(posedge rst_n);
    if (short_reset) begin
      if (rst_rise_time - rst_fall_time > reset_short_max)
        reset_short_max = rst_rise_time - rst_fall_time;
      if (rst_rise_time - rst_fall_time < reset_short_min)
        reset_short_min = rst_rise_time - rst_fall_time;
    end
    che_stall = 0;
    model_reset();
    lnk_link_up = 4'b0101;

    // Answer of the transfer met by the reset
    if (phase != PH_IDLE) begin
      if (phase == PH_WAIT) begin
        merge = rst_fall_time < core_up_seen_by(rst_prev_fall_time, rst_prev_rise_time) &&
            !(rst_pclk_edge_time > setup + 0.01ns && rst_pclk_edge_time > rst_fall_time - 0.01ns);
      end
      allowed = reset_outcome(setup, done, rst_fall_time, rst_rise_time, merge);
      reset_outcomes[allowed]++;
      check_value({name, ": transfer ended"}, aborted, 0);
      if (slverr) begin
        check_value({name, ": read data with PSLVERR"}, rdata, 0);
        if (allowed == OUT_NORMAL) error({name, ": PSLVERR for a transfer the reset did not meet"});
      end else begin
        if (allowed == OUT_ERROR) error({name, ": no PSLVERR for a transfer met by the reset"});
        if (!write) begin
          value = (rst_fall_time > setup) ? old_value : 32'd0;
          if (phase == PH_HELD) value = che_mem[address[13:2]];
          check_value({name, ": read data"}, rdata, value);
        end
      end
    end

    // First transfers after the release, and the target of the transfer
    // met by the reset
    write_after_release = write && !slverr && phase != PH_IDLE && rst_fall_time <= setup;
    if (write) begin
      apb_xfer(0, 16'h0000, 0, rdata, slverr, aborted);
      if (apb_done_time - apb_setup_time + pclk_period > reset_first_max)
        reset_first_max = apb_done_time - apb_setup_time + pclk_period;
      check_value({name, ": first read after the release, PSLVERR"}, slverr, 0);
      check_value({name, ": first read after the release, ID"}, rdata, 32'h4E4B_5231);
      if (phase == PH_HELD) begin
        check_value({name, ": pilot entry after the release"}, che_mem[address[13:2]],
                    write_after_release ? wdata : old_value);
      end else begin
        apb_read(16'h0048, value);
        if (!(value == (write_after_release ? wdata : 32'd0) || (merge && value == wdata))) begin
          error($sformatf("%s: IRQ_EN 0x%0h after the release, 0x%0h written", name, value, wdata));
        end
      end
    end
    value = (next_random() & ERR_ALL) | 32'd1;
    apb_write(16'h0048, value);
    if (!write && apb_done_time - apb_setup_time + pclk_period > reset_first_max)
      reset_first_max = apb_done_time - apb_setup_time + pclk_period;
    exp_irq_en = value;
    apb_check(16'h0048, value, {name, ": write after the release"});
    if (!write) apb_check(16'h0000, 32'h4E4B_5231, {name, ": ID after the release"});
  endtask
  /* verilator lint_on ZERODLY */

  task automatic test_reset_phases();
    string phase_names[PHASES] = '{
        "idle",
        "setup",
        "waiting for the core",
        "request in flight",
        "access held in the core",
        "acknowledge",
        "done",
        "drain"
    };
    for (int phase = 0; phase < PHASES; phase++) begin
      for (int short_reset = 1; short_reset >= 0; short_reset--) begin
        for (int write = 0; write < 2; write++) begin
          for (int step = 0; step < RESET_STEPS; step++) begin
            reset_case(phase, write, step, short_reset, $sformatf(
                       "core reset at %s, %s, step %0d, %s",
                       phase_names[phase],
                       write ? "write" : "read",
                       step,
                       short_reset ? "short" : "long"
                       ));
          end
        end
      end
    end
    $display("tb_seq: resets at every phase: %0d answers normal, %0d PSLVERR, %0d either",
             reset_outcomes[OUT_NORMAL], reset_outcomes[OUT_ERROR], reset_outcomes[OUT_EITHER]);
    $display("tb_seq: short core resets %0.2f to %0.2f ns", reset_short_min / 1ns,
             reset_short_max / 1ns);
    $display("tb_seq: first transfer after the release %0.1f ns at most, bound %0.1f ns",
             reset_first_max / 1ns, APB_BOUND_PCLK * pclk_period / 1ns + APB_BOUND_CLK * 2.035);
    check_all_registers("after core resets at every phase");
  endtask

  task automatic test_apb_reset();
    bit [31:0] rdata;
    bit slverr;
    bit aborted;
    int stalled_entry = 33;

    // A pilot write in flight in the core when the APB side resets: the
    // core completes it and drops the response
    che_stall = 1;
    fork
      begin
        apb_xfer(1, 16'h4000 + 16'(4 * stalled_entry), 32'h2468_ACE0, rdata, slverr, aborted);
        check_value("transfer cut by an APB reset is abandoned", aborted, 1);
      end
      begin
        wait (seq_pil_req);
        repeat (3) @(posedge pclk);
        presetn = 1'b0;
      end
    join

    // The core keeps running during the APB reset
    pulse_events(32'h0001_0000, 16'h0003, '0);
    repeat (20) @(posedge pclk);
    che_stall = 0;
    repeat (20) @(posedge clk);
    exp_pilot[stalled_entry] = 32'h2468_ACE0;
    exp_pilot_known[stalled_entry] = 1;
    check_value("write completed in the core during the APB reset", che_mem[stalled_entry],
                32'h2468_ACE0);

    // First transfer in the first pclk cycle after the APB reset ends
    @(posedge pclk);
    presetn = 1'b1;
    apb_xfer(0, 16'h0000, 0, rdata, slverr, aborted);
    check_value("first read after the APB reset, PSLVERR", slverr, 0);
    check_value("first read after the APB reset, ID", rdata, 32'h4E4B_5231);
    apb_check(16'h4000 + 16'(4 * stalled_entry), 32'h2468_ACE0, "pilot written before the reset");

    // A register write captured by the core before the APB reset
    fork
      begin
        apb_xfer(1, 16'h002C, 32'h0000_00A5, rdata, slverr, aborted);
      end
      begin
        wait (u_dut.u_host.seq_state_q == 2'd1 && u_dut.u_host.seq_addr_q == 16'h002C);
        presetn = 1'b0;
      end
    join
    exp_shadow[7] = 32'h0000_00A5;
    repeat (4) @(posedge pclk);
    presetn = 1'b1;
    check_all_registers("after an APB reset with a captured write");

    // Random APB resets during writes: the write lands or not, never half
    repeat (6) begin
      bit [31:0] old_value = exp_shadow[8];
      bit [31:0] new_value = next_random() & 32'hFFFF;
      fork
        begin
          apb_xfer(1, 16'h0030, new_value, rdata, slverr, aborted);
        end
        begin
          repeat (pick(12)) @(posedge pclk);
          presetn = 1'b0;
        end
      join
      repeat (2 + pick(4)) @(posedge pclk);
      presetn = 1'b1;
      apb_read(16'h0030, rdata);
      if (rdata != old_value && rdata != new_value) begin
        error(
            $sformatf(
            "CFG_BTO 0x%0h after an APB reset, neither 0x%0h nor 0x%0h", rdata, old_value, new_value
            ));
      end
      exp_shadow[8] = rdata;
    end
    check_all_registers("after APB resets");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int  seed;
    real pclk_periods[3];
    seed = 1;
    pclk_periods = '{7.31, 1.37, 3.17};
    void'($value$plusargs("seed=%d", seed));
    rng = 32'h9E37_79B9 ^ (seed * 32'h0100_0193);
    if (rng == 0) rng = 1;
    pclk_choice = 1 + (seed - 1) % 3;
    pclk_period = pclk_periods[pclk_choice-1] * 1ns;
    $display("tb_seq: seed %0d, clk 2.035 ns, pclk %0.2f ns", seed, pclk_periods[pclk_choice-1]);

    model_reset();
    repeat (5) @(posedge pclk);
    repeat (5) @(posedge clk);
    core_rst_raw_n = 1'b1;
    presetn = 1'b1;
    @(posedge rst_n);
    repeat (4) @(posedge pclk);

    test_header();
    test_registers();
    test_schedule();
    test_errors();
    test_counters();
    test_collisions();
    test_saturation();
    test_power();
    test_commit();
    test_tables();
    test_status();
    test_core_reset();
    test_reset_phases();
    test_apb_reset();

    $display("tb_seq: %0d APB transfers, %0.1f pclk cycles each on average, %0d table accesses",
             apb_transfers, real'(apb_cycles) / apb_transfers, che_accesses);
    $display("tb_seq: %0d transfers timed, longest %0.1f ns, %0.0f%% of the bound", apb_timed,
             apb_time_max / 1ns, 100.0 * apb_bound_use_max);
    if (errors == 0) begin
      $display("PASS tb_seq");
    end else begin
      $display("FAIL tb_seq: %0d errors, first: %s", errors, first_error);
    end
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL tb_seq: timeout");
    $finish;
  end

endmodule

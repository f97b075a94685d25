// ============================================================================
// nkr_seq_stat.v  Errors, interrupt, power meter and counters
// ============================================================================

module nkr_seq_stat #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    // Register bus
    input seq_bus_rd,
    input seq_bus_wr,
    input [15:0] seq_bus_addr,
    input [31:0] seq_bus_wdata,
    output [31:0] seq_stat_rdata,
    output seq_stat_hit,
    // Events
    input [NKR_ERR_W-1:0] top_err,
    input [NKR_CNT_W-1:0] top_cnt,
    input [NKR_ANTENNAS-1:0] ing_sat_inc,
    input [NKR_ANTENNAS-1:0] dl_sat_inc,
    input [2:0] lnk_stale_epoch,
    input seq_commit_ok,
    input seq_commit_bad,
    input seq_commit_late,
    input seq_commit_armed,
    // Power meter
    input ing_pwr_valid,
    input [18:0] ing_pwr_tag,
    input [47:0] ing_pwr_sum,
    input [31:0] ing_pwr_count,
    // Link status, bit 0 up, 1 child 0, 2 child 1, 3 spare
    input [3:0] lnk_link_up,
    output irq
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  localparam [NKR_ERR_W-1:0] ERR_MASK = (1 << NKR_ERR_USED) - 1;
  localparam integer CNT_SPAN = 4 * (NKR_CNT_REGS - 1);
  localparam integer SAT_SPAN = 4 * (NKR_ANTENNAS - 1);
  localparam [15:0] CNT_LAST = NKR_REG_CNT_BASE + CNT_SPAN[15:0];
  localparam [15:0] SAT_LAST = NKR_REG_SAT_BASE + SAT_SPAN[15:0];
  localparam [15:0] DL_SAT_LAST = NKR_REG_DL_SAT_BASE + SAT_SPAN[15:0];
  localparam CNT_IDX_W = $clog2(NKR_CNT_REGS);

  wire [15:0] seq_addr = seq_bus_addr;
  wire seq_aligned = seq_addr[1:0] == 2'b00;

  wire seq_hit_status = seq_addr == NKR_REG_STATUS;
  wire seq_hit_err = seq_addr == NKR_REG_ERR;
  wire seq_hit_irq_en = seq_addr == NKR_REG_IRQ_EN;
  wire seq_hit_irq_status = seq_addr == NKR_REG_IRQ_STATUS;
  wire seq_hit_pwr_sym = seq_addr == NKR_REG_PWR_SYM;
  wire seq_hit_pwr_lo = seq_addr == NKR_REG_PWR_LO;
  wire seq_hit_pwr_hi = seq_addr == NKR_REG_PWR_HI;
  wire seq_hit_pwr_count = seq_addr == NKR_REG_PWR_COUNT;
  wire seq_hit_cnt = seq_aligned && seq_addr >= NKR_REG_CNT_BASE && seq_addr <= CNT_LAST;
  wire seq_hit_sat = seq_aligned && seq_addr >= NKR_REG_SAT_BASE && seq_addr <= SAT_LAST;
  wire seq_hit_dl_sat = seq_aligned && seq_addr >= NKR_REG_DL_SAT_BASE && seq_addr <= DL_SAT_LAST;

  wire [CNT_IDX_W-1:0] seq_cnt_index = seq_addr[CNT_IDX_W+1:2];
  wire [NKR_ANT_W-1:0] seq_sat_index = seq_addr[NKR_ANT_W+1:2];

  // --------------------------------------------------------------------------
  // Errors and interrupt
  // --------------------------------------------------------------------------
  reg [NKR_ERR_W-1:0] seq_err_q;
  reg [NKR_ERR_W-1:0] seq_irq_en_q;
  reg seq_irq_q;

  wire seq_stale_epoch = |lnk_stale_epoch;

  wire [NKR_ERR_W-1:0] seq_err_own = ({{(NKR_ERR_W - 1) {1'b0}}, seq_commit_ok} << NKR_ERR_COMMIT) |
      ({{(NKR_ERR_W - 1) {1'b0}}, seq_commit_bad} << NKR_ERR_CFG_ILLEGAL) |
      ({{(NKR_ERR_W - 1) {1'b0}}, seq_commit_late} << NKR_ERR_CFG_LATE) |
      ({{(NKR_ERR_W - 1) {1'b0}}, seq_stale_epoch} << NKR_ERR_STALE_EPOCH);
  wire [NKR_ERR_W-1:0] seq_err_clear = seq_bus_wdata & {NKR_ERR_W{seq_bus_wr && seq_hit_err}};
  wire [NKR_ERR_W-1:0] seq_irq_status = seq_err_q & seq_irq_en_q;

  // A bit cleared while its error pulses stays set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_err_q    <= {NKR_ERR_W{1'b0}};
      seq_irq_en_q <= {NKR_ERR_W{1'b0}};
      seq_irq_q    <= 1'b0;
    end else begin
      seq_err_q <= ((seq_err_q & ~seq_err_clear) | top_err | seq_err_own) & ERR_MASK;
      if (seq_bus_wr && seq_hit_irq_en) begin
        seq_irq_en_q <= seq_bus_wdata & ERR_MASK;
      end
      seq_irq_q <= |seq_irq_status;
    end
  end

  // --------------------------------------------------------------------------
  // Power meter
  // --------------------------------------------------------------------------
  reg [18:0] seq_pwr_tag_q;
  reg [47:0] seq_pwr_sum_q;
  reg [31:0] seq_pwr_count_q;
  reg [47:0] seq_pwr_sum_held_q;
  reg [31:0] seq_pwr_count_held_q;

  // The PWR_SYM read copies the live set in the cycle it reads the tag, so
  // a symbol ending in that cycle updates the live set only afterwards.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_pwr_tag_q        <= 19'd0;
      seq_pwr_sum_q        <= 48'd0;
      seq_pwr_count_q      <= 32'd0;
      seq_pwr_sum_held_q   <= 48'd0;
      seq_pwr_count_held_q <= 32'd0;
    end else begin
      if (ing_pwr_valid) begin
        seq_pwr_tag_q   <= ing_pwr_tag;
        seq_pwr_sum_q   <= ing_pwr_sum;
        seq_pwr_count_q <= ing_pwr_count;
      end
      if (seq_bus_rd && seq_hit_pwr_sym) begin
        seq_pwr_sum_held_q   <= seq_pwr_sum_q;
        seq_pwr_count_held_q <= seq_pwr_count_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Event counters
  // --------------------------------------------------------------------------
  // A clear in the cycle of an event leaves a count of one. The stale-epoch
  // counter has no unit pulse of its own, so seq counts the link's ports,
  // once a cycle for the three together.
  wire [NKR_CNT_REGS-1:0] seq_cnt_event = {seq_stale_epoch, top_cnt};
  wire [31:0] seq_cnt_word[0:NKR_CNT_REGS-1];

  genvar cnt_index;
  generate
    for (cnt_index = 0; cnt_index < NKR_CNT_REGS; cnt_index = cnt_index + 1) begin : g_cnt
      localparam [CNT_IDX_W-1:0] INDEX = cnt_index;

      reg  [31:0] count_q;
      wire        clear = seq_bus_wr && seq_hit_cnt && seq_cnt_index == INDEX;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= 32'd0;
        end else if (clear) begin
          count_q <= {31'd0, seq_cnt_event[cnt_index]};
        end else if (seq_cnt_event[cnt_index] && count_q != 32'hFFFF_FFFF) begin
          count_q <= count_q + 32'd1;
        end
      end

      assign seq_cnt_word[cnt_index] = count_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Saturation counters
  // --------------------------------------------------------------------------
  wire [15:0] seq_sat_word[0:NKR_ANTENNAS-1];

  genvar ant_index;
  generate
    for (ant_index = 0; ant_index < NKR_ANTENNAS; ant_index = ant_index + 1) begin : g_sat
      localparam [NKR_ANT_W-1:0] INDEX = ant_index;

      reg  [15:0] count_q;
      wire        clear = seq_bus_wr && seq_hit_sat && seq_sat_index == INDEX;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= 16'd0;
        end else if (clear) begin
          count_q <= {15'd0, ing_sat_inc[ant_index]};
        end else if (ing_sat_inc[ant_index] && count_q != 16'hFFFF) begin
          count_q <= count_q + 16'd1;
        end
      end

      assign seq_sat_word[ant_index] = count_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Downlink saturation counters
  // --------------------------------------------------------------------------
  wire [15:0] seq_dl_sat_word[0:NKR_ANTENNAS-1];

  generate
    for (ant_index = 0; ant_index < NKR_ANTENNAS; ant_index = ant_index + 1) begin : g_dl_sat
      localparam [NKR_ANT_W-1:0] INDEX = ant_index;

      reg  [15:0] count_q;
      wire        clear = seq_bus_wr && seq_hit_dl_sat && seq_sat_index == INDEX;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= 16'd0;
        end else if (clear) begin
          count_q <= {15'd0, dl_sat_inc[ant_index]};
        end else if (dl_sat_inc[ant_index] && count_q != 16'hFFFF) begin
          count_q <= count_q + 16'd1;
        end
      end

      assign seq_dl_sat_word[ant_index] = count_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  reg [31:0] seq_rdata;

  always @(*) begin
    seq_rdata = 32'd0;
    if (seq_hit_status) begin
      seq_rdata = {23'd0, seq_commit_armed, 4'd0, lnk_link_up};
    end
    if (seq_hit_err) begin
      seq_rdata = seq_err_q;
    end
    if (seq_hit_irq_en) begin
      seq_rdata = seq_irq_en_q;
    end
    if (seq_hit_irq_status) begin
      seq_rdata = seq_irq_status;
    end
    if (seq_hit_pwr_sym) begin
      seq_rdata = {13'd0, seq_pwr_tag_q};
    end
    if (seq_hit_pwr_lo) begin
      seq_rdata = seq_pwr_sum_held_q[31:0];
    end
    if (seq_hit_pwr_hi) begin
      seq_rdata = {16'd0, seq_pwr_sum_held_q[47:32]};
    end
    if (seq_hit_pwr_count) begin
      seq_rdata = seq_pwr_count_held_q;
    end
    if (seq_hit_cnt) begin
      seq_rdata = seq_cnt_word[seq_cnt_index];
    end
    if (seq_hit_sat) begin
      seq_rdata = {16'd0, seq_sat_word[seq_sat_index]};
    end
    if (seq_hit_dl_sat) begin
      seq_rdata = {16'd0, seq_dl_sat_word[seq_sat_index]};
    end
  end

  assign seq_stat_rdata = seq_rdata;
  assign seq_stat_hit = seq_hit_status || seq_hit_err || seq_hit_irq_en || seq_hit_irq_status ||
      seq_hit_pwr_sym || seq_hit_pwr_lo || seq_hit_pwr_hi || seq_hit_pwr_count || seq_hit_cnt ||
      seq_hit_sat || seq_hit_dl_sat;

  assign irq = seq_irq_q;

endmodule

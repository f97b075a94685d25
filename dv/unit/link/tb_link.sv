// ============================================================================
// tb_link.sv  Unit test of the tree port, a parent and two children
// ============================================================================

// The scoreboard and line model update shared state with blocking
// assignments at the clock, the resets are driven from tasks that also
// sample them, and counters mix widths freely.
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_link;

  // Set when the RAM wrapper maps to the register-file macros
  parameter int TB_MACROS = 0;

  `include "nkr_defs.vh"
  `include "nkr_link_defs.vh"

  localparam int HOP = 50;
  localparam int CHIPS = 3;
  localparam int LINES = 4;
  localparam int DRIVERS = 6;
  localparam int SINKS = 8;

  // Chips
  localparam int PARENT = 0;
  localparam int CHILD0 = 1;
  localparam int CHILD1 = 2;

  // Drivers
  localparam int D_C0_GRAM = 0;
  localparam int D_C0_DET = 1;
  localparam int D_C1_GRAM = 2;
  localparam int D_C1_DET = 3;
  localparam int D_INV = 4;
  localparam int D_DL = 5;

  // Sinks and the driver that feeds each
  localparam int S_C0_INV = 4;
  localparam int S_C1_INV = 6;
  localparam int SINK_SOURCE[SINKS] = '{0, 1, 2, 3, 4, 5, 4, 5};
  localparam int SINK_CHIP[SINKS] = '{0, 0, 0, 0, 1, 1, 2, 2};
  localparam int DRIVER_CHIP[DRIVERS] = '{1, 1, 2, 2, 0, 0};

  // Lines: 0 parent to child 0, 1 child 0 to parent, 2 parent to child 1,
  // 3 child 1 to parent
  localparam int LINE_SENDER[LINES] = '{0, 1, 0, 2};

  // Delivery bound after the last error, and link-up bound after a reset
  localparam longint DELIVERY_BOUND = 2048;
  localparam longint UP_BOUND = 2000;

  // ==========================================================================
  // Clock and resets
  // ==========================================================================
  logic   clk;
  logic   rst_n [CHIPS];
  longint cycle;

  initial begin
    for (int c = 0; c < CHIPS; c++) rst_n[c] = 1'b1;
    #0.1ns;
    for (int c = 0; c < CHIPS; c++) rst_n[c] = 1'b0;
  end

  initial begin
    clk = 1'b0;
    forever #1.0175ns clk = !clk;
  end

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle <= cycle + 1;
  end

  int    errors = 0;
  string first_error = "";

  function automatic void fail(input string message);
    if (errors == 0) first_error = message;
    if (errors < 30) $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // ==========================================================================
  // Chips
  // ==========================================================================
  // Lines as {valid, ctrl, data}
  logic [257:0] line_tx      [LINES];
  logic [257:0] line_rx      [LINES];

  logic         drive_valid  [DRIVERS];
  logic [255:0] drive_data   [DRIVERS];
  logic         drive_last   [DRIVERS];
  wire          drive_ready  [DRIVERS];
  wire          sink_valid   [SINKS];
  wire  [255:0] sink_data    [SINKS];
  wire          sink_last    [SINKS];
  logic         sink_ready   [SINKS];

  wire  [  3:0] link_up      [CHIPS];
  wire  [  5:0] link_state   [CHIPS];
  wire  [  2:0] link_stale   [CHIPS];
  wire  [ 31:0] link_err     [CHIPS];
  wire  [ 15:0] link_cnt     [CHIPS];

  // Ports that face no chip
  wire          idle_valid   [10];
  wire  [255:0] idle_data    [10];
  wire          idle_last    [10];
  wire          idle_ready   [6];
  wire          idle_tx_valid[5];
  wire          idle_tx_ctrl [5];
  wire  [255:0] idle_tx_data [5];

  nkr_link u_parent (
      .clk              (clk),
      .rst_n            (rst_n[PARENT]),
      .cfg_root         (1'b1),
      .cfg_parent_en    (1'b0),
      .cfg_child_en     (2'b11),
      .up_tx_valid      (idle_tx_valid[0]),
      .up_tx_ctrl       (idle_tx_ctrl[0]),
      .up_tx_data       (idle_tx_data[0]),
      .up_rx_valid      (1'b0),
      .up_rx_ctrl       (1'b0),
      .up_rx_data       (256'd0),
      .dn0_tx_valid     (line_tx[0][257]),
      .dn0_tx_ctrl      (line_tx[0][256]),
      .dn0_tx_data      (line_tx[0][255:0]),
      .dn0_rx_valid     (line_rx[1][257]),
      .dn0_rx_ctrl      (line_rx[1][256]),
      .dn0_rx_data      (line_rx[1][255:0]),
      .dn1_tx_valid     (line_tx[2][257]),
      .dn1_tx_ctrl      (line_tx[2][256]),
      .dn1_tx_data      (line_tx[2][255:0]),
      .dn1_rx_valid     (line_rx[3][257]),
      .dn1_rx_ctrl      (line_rx[3][256]),
      .dn1_rx_data      (line_rx[3][255:0]),
      .gram_up_valid    (1'b0),
      .gram_up_data     (256'd0),
      .gram_up_last     (1'b0),
      .lnk_up_gram_ready(idle_ready[0]),
      .post_up_valid    (1'b0),
      .post_up_data     (256'd0),
      .post_up_last     (1'b0),
      .lnk_up_det_ready (idle_ready[1]),
      .lnk_up_inv_valid (idle_valid[0]),
      .lnk_up_inv_data  (idle_data[0]),
      .lnk_up_inv_last  (idle_last[0]),
      .wgen_up_inv_ready(1'b1),
      .lnk_up_dl_valid  (idle_valid[1]),
      .lnk_up_dl_data   (idle_data[1]),
      .lnk_up_dl_last   (idle_last[1]),
      .dl_up_dl_ready   (1'b1),
      .lnk_c0_gram_valid(sink_valid[0]),
      .lnk_c0_gram_data (sink_data[0]),
      .lnk_c0_gram_last (sink_last[0]),
      .gram_c0_ready    (sink_ready[0]),
      .lnk_c0_det_valid (sink_valid[1]),
      .lnk_c0_det_data  (sink_data[1]),
      .lnk_c0_det_last  (sink_last[1]),
      .post_c0_det_ready(sink_ready[1]),
      .lnk_c1_gram_valid(sink_valid[2]),
      .lnk_c1_gram_data (sink_data[2]),
      .lnk_c1_gram_last (sink_last[2]),
      .gram_c1_ready    (sink_ready[2]),
      .lnk_c1_det_valid (sink_valid[3]),
      .lnk_c1_det_data  (sink_data[3]),
      .lnk_c1_det_last  (sink_last[3]),
      .post_c1_det_ready(sink_ready[3]),
      .inv_dn_valid     (drive_valid[D_INV]),
      .inv_dn_data      (drive_data[D_INV]),
      .inv_dn_last      (drive_last[D_INV]),
      .lnk_dn_inv_ready (drive_ready[D_INV]),
      .dl_dn_valid      (drive_valid[D_DL]),
      .dl_dn_data       (drive_data[D_DL]),
      .dl_dn_last       (drive_last[D_DL]),
      .lnk_dn_dl_ready  (drive_ready[D_DL]),
      .lnk_link_up      (link_up[PARENT]),
      .lnk_state        (link_state[PARENT]),
      .lnk_stale_epoch  (link_stale[PARENT]),
      .lnk_err          (link_err[PARENT]),
      .lnk_cnt          (link_cnt[PARENT])
  );

  nkr_link u_child0 (
      .clk              (clk),
      .rst_n            (rst_n[CHILD0]),
      .cfg_root         (1'b0),
      .cfg_parent_en    (1'b1),
      .cfg_child_en     (2'b00),
      .up_tx_valid      (line_tx[1][257]),
      .up_tx_ctrl       (line_tx[1][256]),
      .up_tx_data       (line_tx[1][255:0]),
      .up_rx_valid      (line_rx[0][257]),
      .up_rx_ctrl       (line_rx[0][256]),
      .up_rx_data       (line_rx[0][255:0]),
      .dn0_tx_valid     (idle_tx_valid[1]),
      .dn0_tx_ctrl      (idle_tx_ctrl[1]),
      .dn0_tx_data      (idle_tx_data[1]),
      .dn0_rx_valid     (1'b0),
      .dn0_rx_ctrl      (1'b0),
      .dn0_rx_data      (256'd0),
      .dn1_tx_valid     (idle_tx_valid[2]),
      .dn1_tx_ctrl      (idle_tx_ctrl[2]),
      .dn1_tx_data      (idle_tx_data[2]),
      .dn1_rx_valid     (1'b0),
      .dn1_rx_ctrl      (1'b0),
      .dn1_rx_data      (256'd0),
      .gram_up_valid    (drive_valid[D_C0_GRAM]),
      .gram_up_data     (drive_data[D_C0_GRAM]),
      .gram_up_last     (drive_last[D_C0_GRAM]),
      .lnk_up_gram_ready(drive_ready[D_C0_GRAM]),
      .post_up_valid    (drive_valid[D_C0_DET]),
      .post_up_data     (drive_data[D_C0_DET]),
      .post_up_last     (drive_last[D_C0_DET]),
      .lnk_up_det_ready (drive_ready[D_C0_DET]),
      .lnk_up_inv_valid (sink_valid[4]),
      .lnk_up_inv_data  (sink_data[4]),
      .lnk_up_inv_last  (sink_last[4]),
      .wgen_up_inv_ready(sink_ready[4]),
      .lnk_up_dl_valid  (sink_valid[5]),
      .lnk_up_dl_data   (sink_data[5]),
      .lnk_up_dl_last   (sink_last[5]),
      .dl_up_dl_ready   (sink_ready[5]),
      .lnk_c0_gram_valid(idle_valid[2]),
      .lnk_c0_gram_data (idle_data[2]),
      .lnk_c0_gram_last (idle_last[2]),
      .gram_c0_ready    (1'b1),
      .lnk_c0_det_valid (idle_valid[3]),
      .lnk_c0_det_data  (idle_data[3]),
      .lnk_c0_det_last  (idle_last[3]),
      .post_c0_det_ready(1'b1),
      .lnk_c1_gram_valid(idle_valid[4]),
      .lnk_c1_gram_data (idle_data[4]),
      .lnk_c1_gram_last (idle_last[4]),
      .gram_c1_ready    (1'b1),
      .lnk_c1_det_valid (idle_valid[5]),
      .lnk_c1_det_data  (idle_data[5]),
      .lnk_c1_det_last  (idle_last[5]),
      .post_c1_det_ready(1'b1),
      .inv_dn_valid     (1'b0),
      .inv_dn_data      (256'd0),
      .inv_dn_last      (1'b0),
      .lnk_dn_inv_ready (idle_ready[2]),
      .dl_dn_valid      (1'b0),
      .dl_dn_data       (256'd0),
      .dl_dn_last       (1'b0),
      .lnk_dn_dl_ready  (idle_ready[3]),
      .lnk_link_up      (link_up[CHILD0]),
      .lnk_state        (link_state[CHILD0]),
      .lnk_stale_epoch  (link_stale[CHILD0]),
      .lnk_err          (link_err[CHILD0]),
      .lnk_cnt          (link_cnt[CHILD0])
  );

  // Child 1 leaves its child ports enabled and unconnected, so a port that
  // never hears its partner is exercised as well.
  nkr_link u_child1 (
      .clk              (clk),
      .rst_n            (rst_n[CHILD1]),
      .cfg_root         (1'b0),
      .cfg_parent_en    (1'b1),
      .cfg_child_en     (2'b10),
      .up_tx_valid      (line_tx[3][257]),
      .up_tx_ctrl       (line_tx[3][256]),
      .up_tx_data       (line_tx[3][255:0]),
      .up_rx_valid      (line_rx[2][257]),
      .up_rx_ctrl       (line_rx[2][256]),
      .up_rx_data       (line_rx[2][255:0]),
      .dn0_tx_valid     (idle_tx_valid[3]),
      .dn0_tx_ctrl      (idle_tx_ctrl[3]),
      .dn0_tx_data      (idle_tx_data[3]),
      .dn0_rx_valid     (1'b0),
      .dn0_rx_ctrl      (1'b0),
      .dn0_rx_data      (256'd0),
      .dn1_tx_valid     (idle_tx_valid[4]),
      .dn1_tx_ctrl      (idle_tx_ctrl[4]),
      .dn1_tx_data      (idle_tx_data[4]),
      .dn1_rx_valid     (1'b0),
      .dn1_rx_ctrl      (1'b0),
      .dn1_rx_data      (256'd0),
      .gram_up_valid    (drive_valid[D_C1_GRAM]),
      .gram_up_data     (drive_data[D_C1_GRAM]),
      .gram_up_last     (drive_last[D_C1_GRAM]),
      .lnk_up_gram_ready(drive_ready[D_C1_GRAM]),
      .post_up_valid    (drive_valid[D_C1_DET]),
      .post_up_data     (drive_data[D_C1_DET]),
      .post_up_last     (drive_last[D_C1_DET]),
      .lnk_up_det_ready (drive_ready[D_C1_DET]),
      .lnk_up_inv_valid (sink_valid[6]),
      .lnk_up_inv_data  (sink_data[6]),
      .lnk_up_inv_last  (sink_last[6]),
      .wgen_up_inv_ready(sink_ready[6]),
      .lnk_up_dl_valid  (sink_valid[7]),
      .lnk_up_dl_data   (sink_data[7]),
      .lnk_up_dl_last   (sink_last[7]),
      .dl_up_dl_ready   (sink_ready[7]),
      .lnk_c0_gram_valid(idle_valid[6]),
      .lnk_c0_gram_data (idle_data[6]),
      .lnk_c0_gram_last (idle_last[6]),
      .gram_c0_ready    (1'b1),
      .lnk_c0_det_valid (idle_valid[7]),
      .lnk_c0_det_data  (idle_data[7]),
      .lnk_c0_det_last  (idle_last[7]),
      .post_c0_det_ready(1'b1),
      .lnk_c1_gram_valid(idle_valid[8]),
      .lnk_c1_gram_data (idle_data[8]),
      .lnk_c1_gram_last (idle_last[8]),
      .gram_c1_ready    (1'b1),
      .lnk_c1_det_valid (idle_valid[9]),
      .lnk_c1_det_data  (idle_data[9]),
      .lnk_c1_det_last  (idle_last[9]),
      .post_c1_det_ready(1'b1),
      .inv_dn_valid     (1'b0),
      .inv_dn_data      (256'd0),
      .inv_dn_last      (1'b0),
      .lnk_dn_inv_ready (idle_ready[4]),
      .dl_dn_valid      (1'b0),
      .dl_dn_data       (256'd0),
      .dl_dn_last       (1'b0),
      .lnk_dn_dl_ready  (idle_ready[5]),
      .lnk_link_up      (link_up[CHILD1]),
      .lnk_state        (link_state[CHILD1]),
      .lnk_stale_epoch  (link_stale[CHILD1]),
      .lnk_err          (link_err[CHILD1]),
      .lnk_cnt          (link_cnt[CHILD1])
  );

  wire all_up = link_up[PARENT][1] && link_up[PARENT][2] && link_up[CHILD0][0] &&
      link_up[CHILD1][0];

  // ==========================================================================
  // SerDes model
  // ==========================================================================
  // Each line is a 50-cycle delay. Faults are applied as a beat leaves the
  // line, where the next beat is known, so a control beat can be told from
  // a frame header.
  typedef enum int {
    F_NONE,
    F_HEADER,
    F_PAYLOAD,
    F_CONTROL,
    F_DROP
  } fault_e;

  logic   [257:0] line_q          [LINES][HOP];
  int             crc_rate        [LINES];  // one beat in crc_rate corrupted, 0 for none
  int             drop_rate       [LINES];  // one control beat in drop_rate dropped
  fault_e         chosen_fault    [LINES];
  int             chosen_skip     [LINES];
  longint         fault_count     [LINES];
  longint         last_error_cycle;

  initial begin
    for (int d = 0; d < LINES; d++) begin
      crc_rate[d]     = 0;
      drop_rate[d]    = 0;
      chosen_fault[d] = F_NONE;
      chosen_skip[d]  = 0;
      fault_count[d]  = 0;
    end
    last_error_cycle = 0;
  end

  function automatic logic [257:0] line_fault(input int d, input logic [257:0] beat,
                                               input logic [257:0] next);
    logic   [257:0] out;
    logic           is_unit;
    logic           is_control;
    logic           is_payload;
    fault_e         kind;
    out        = beat;
    is_unit    = beat[257] && beat[256];
    is_control = is_unit && !(next[257] && !next[256]);
    is_payload = beat[257] && !beat[256];
    kind       = F_NONE;
    if (chosen_fault[d] != F_NONE &&
        ((chosen_fault[d] == F_HEADER && is_unit && !is_control) ||
         (chosen_fault[d] == F_PAYLOAD && is_payload) ||
         ((chosen_fault[d] == F_CONTROL || chosen_fault[d] == F_DROP) && is_control))) begin
      if (chosen_skip[d] == 0) begin
        kind            = chosen_fault[d];
        chosen_fault[d] = F_NONE;
      end else begin
        chosen_skip[d]--;
      end
    end
    if (kind == F_NONE && beat[257] && crc_rate[d] != 0 && $urandom_range(crc_rate[d] - 1) == 0) begin
      kind = F_PAYLOAD;
    end
    if (kind == F_NONE && is_control && drop_rate[d] != 0 &&
        $urandom_range(drop_rate[d] - 1) == 0) begin
      kind = F_DROP;
    end
    if (kind == F_DROP) begin
      out[257] = 1'b0;
    end else if (kind != F_NONE) begin
      out[$urandom_range(255)] ^= 1'b1;
    end
    if (kind != F_NONE) begin
      last_error_cycle = cycle;
      fault_count[d]++;
    end
    return out;
  endfunction

  always @(posedge clk) begin
    for (int d = 0; d < LINES; d++) begin
      line_rx[d] <= line_fault(d, line_q[d][HOP-1], line_q[d][HOP-2]);
      for (int i = HOP - 1; i > 0; i--) line_q[d][i] <= line_q[d][i-1];
      line_q[d][0] <= line_tx[d];
    end
  end

  // ==========================================================================
  // Line CRC monitor
  // ==========================================================================
  // A bit-serial CRC-32 of every unit sent, independent of the design's
  // matrices: payload beats first, then the header with its CRC field zero.
  function automatic logic [31:0] crc_beat(input logic [31:0] crc, input logic [255:0] beat);
    for (int b = 255; b >= 0; b--) begin
      logic feedback;
      feedback = crc[31] ^ beat[b];
      crc = {crc[30:0], 1'b0} ^ (feedback ? NKR_LINK_CRC_POLY : 32'd0);
    end
    return crc;
  endfunction

  logic [255:0] mon_header [LINES];
  logic [ 31:0] mon_crc    [LINES];
  logic         mon_open   [LINES];
  longint       mon_units  [LINES];
  longint       mon_nacks  [LINES];

  // Set while no fault is injected and no chip is reset
  bit           clean;
  string        clean_what;
  longint       clean_nacks;

  task automatic monitor_close(input int d);
    logic [255:0] header;
    logic [ 31:0] crc;
    header = mon_header[d];
    header[255:224] = 32'd0;
    crc = crc_beat(mon_crc[d], header);
    if (crc !== mon_header[d][255:224]) begin
      fail($sformatf("line %0d carried a unit with CRC %08x, expected %08x", d,
                     mon_header[d][255:224], crc));
    end
    mon_units[d]++;
    mon_open[d] = 1'b0;
  endtask

  initial begin
    for (int d = 0; d < LINES; d++) begin
      mon_open[d]  = 1'b0;
      mon_units[d] = 0;
      mon_nacks[d] = 0;
    end
    clean       = 1'b0;
    clean_what  = "";
    clean_nacks = 0;
  end

  always @(posedge clk) begin
    for (int d = 0; d < LINES; d++) begin
      logic [257:0] beat;
      beat = line_tx[d];

      // A unit cut short by its sender's reset is not checked
      if (!rst_n[LINE_SENDER[d]]) mon_open[d] = 1'b0;
      if (mon_open[d] && !(beat[257] && !beat[256])) monitor_close(d);
      if (beat[257] && beat[256]) begin
        if (beat[NKR_LINK_TYPE_LSB+:NKR_LINK_TYPE_W] == NKR_LINK_T_NACK) begin
          mon_nacks[d]++;
          if (clean) begin
            fail($sformatf("%s: line %0d carried a NACK with no fault injected", clean_what, d));
          end
        end
        mon_header[d] = beat[255:0];
        mon_crc[d]    = NKR_LINK_CRC_INIT;
        mon_open[d]   = 1'b1;
      end else if (beat[257]) begin
        if (!mon_open[d]) fail($sformatf("line %0d carried a payload beat outside a frame", d));
        else mon_crc[d] = crc_beat(mon_crc[d], beat[255:0]);
      end
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================
  typedef struct {
    logic [255:0] data;
    logic         last;
    longint       sent;
    longint       packet_sent;
  } beat_t;

  beat_t  expected       [SINKS][$];
  int     drive_percent  [DRIVERS];
  int     packet_min     [DRIVERS];
  int     packet_max     [DRIVERS];
  bit     drive_on       [DRIVERS];
  longint serial         [DRIVERS];
  int     beat_index     [DRIVERS];
  int     packet_len     [DRIVERS];
  longint accepted       [DRIVERS];
  longint stall_cycles   [DRIVERS];
  longint stall_run      [DRIVERS];
  longint stall_run_max  [DRIVERS];
  longint packet_sent    [DRIVERS];
  int     sink_percent   [SINKS];
  longint delivered      [SINKS];
  longint lost           [SINKS];
  longint worst_latency  [SINKS];
  longint last_latency   [SINKS];

  // Packet framing as each sink sees it
  bit     sink_open      [SINKS];
  longint sink_serial    [SINKS];
  longint cut_packets    [SINKS];

  // Line-rate pacing in tokens of 1/100 beat
  bit     paced          [DRIVERS];
  int     pace_tokens    [DRIVERS];
  int     pace_rate      [DRIVERS];

  // Loss is allowed only for beats of packets begun before loss_until
  longint loss_until;
  bit     lossy;

  function automatic logic [255:0] beat_data(input int driver, input longint number,
                                             input int index, input int len);
    logic [255:0] data;
    data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    data[255:252] = 4'(driver);
    data[251:220] = 32'(number);
    data[219:212] = 8'(index);
    data[211:204] = 8'(len);
    return data;
  endfunction

  task automatic next_beat(input int driver);
    if (beat_index[driver] == packet_len[driver]) begin
      packet_len[driver] = $urandom_range(packet_max[driver], packet_min[driver]);
      beat_index[driver] = 0;
    end
    // The beat changes after the edge, so the link samples the one offered
    drive_data[driver] <= beat_data(driver, serial[driver], beat_index[driver],
                                    packet_len[driver]);
    drive_last[driver] <= beat_index[driver] == packet_len[driver] - 1;
    beat_index[driver]++;
    serial[driver]++;
  endtask

  initial begin
    lossy      = 1'b0;
    loss_until = 0;
    for (int i = 0; i < DRIVERS; i++) begin
      drive_valid[i]   = 1'b0;
      drive_last[i]    = 1'b0;
      drive_data[i]    = '0;
      drive_percent[i] = 30;
      packet_min[i]    = 1;
      packet_max[i]    = 40;
      drive_on[i]      = 1'b0;
      serial[i]        = 0;
      beat_index[i]    = 0;
      packet_len[i]    = 0;
      accepted[i]      = 0;
      stall_cycles[i]  = 0;
      stall_run[i]     = 0;
      stall_run_max[i] = 0;
      packet_sent[i]   = 0;
      paced[i]         = 1'b0;
      pace_tokens[i]   = 0;
      pace_rate[i]     = 80;
    end
    for (int s = 0; s < SINKS; s++) begin
      sink_ready[s]    = 1'b0;
      sink_percent[s]  = 60;
      delivered[s]     = 0;
      lost[s]          = 0;
      worst_latency[s] = 0;
      last_latency[s]  = 0;
      sink_open[s]     = 1'b0;
      sink_serial[s]   = 0;
      cut_packets[s]   = 0;
    end
  end

  always @(posedge clk) begin
    for (int i = 0; i < DRIVERS; i++) begin
      bit fire;
      bit offer;
      fire = drive_valid[i] && drive_ready[i];
      if (fire) begin
        beat_t beat;
        beat.data = drive_data[i];
        beat.last = drive_last[i];
        beat.sent = cycle;
        if (drive_data[i][219:212] == 8'd0) packet_sent[i] = cycle;
        beat.packet_sent = packet_sent[i];
        for (int s = 0; s < SINKS; s++) begin
          if (SINK_SOURCE[s] == i) expected[s].push_back(beat);
        end
        accepted[i]++;
        if (paced[i]) pace_tokens[i] -= 100;
      end
      if (drive_valid[i] && !drive_ready[i]) begin
        stall_cycles[i]++;
        stall_run[i]++;
        if (stall_run[i] > stall_run_max[i]) stall_run_max[i] = stall_run[i];
      end else begin
        stall_run[i] = 0;
      end
      if (paced[i] && pace_tokens[i] < 400) pace_tokens[i] += pace_rate[i];

      // A beat offered stays until it is taken, and a packet once begun is
      // finished after the traffic stops, as the clients do
      if (fire || !drive_valid[i]) begin
        offer = (drive_on[i] || beat_index[i] != packet_len[i]) &&
            (paced[i] ? pace_tokens[i] >= 100 : $urandom_range(99) < drive_percent[i]);
        if (offer) next_beat(i);
        drive_valid[i] <= offer;
      end
    end
  end

  // ==========================================================================
  // Sinks and scoreboard
  // ==========================================================================
  // A packet cut by a session flush ends with last on its final delivered
  // beat, so a sink never sees one packet run into the next.
  task automatic check_framing(input int s, input logic [255:0] data, input logic last);
    if (data[219:212] == 8'd0 && sink_open[s]) begin
      fail($sformatf("sink %0d got the start of serial %0d inside an open packet", s,
                     data[251:220]));
    end
    if (data[219:212] != 8'd0 && (!sink_open[s] || 32'(data[251:220]) != 32'(sink_serial[s] + 1))) begin
      fail($sformatf("sink %0d got beat %0d of serial %0d without the beat before it", s,
                     data[219:212], data[251:220]));
    end
    sink_open[s]   = !last;
    sink_serial[s] = data[251:220];
  endtask

  task automatic check_beat(input int s, input logic [255:0] data, input logic last);
    int found;
    bit cut;
    found = -1;
    cut   = 1'b0;
    check_framing(s, data, last);
    for (int i = 0; i < expected[s].size(); i++) begin
      if (expected[s][i].data == data && expected[s][i].last == last) begin
        found = i;
        break;
      end
      if (lossy && expected[s][i].data == data && last) begin
        found = i;
        cut   = 1'b1;
        break;
      end
      if (!lossy) break;
    end
    if (cut) cut_packets[s]++;
    if (found < 0) begin
      fail($sformatf("sink %0d delivered beat %0d of serial %0d last %0d, expected next %s", s,
                     data[219:212], data[251:220], last, expected[s].size() == 0 ? "none" :
                     $sformatf("beat %0d of serial %0d last %0d", expected[s][0].data[219:212],
                               expected[s][0].data[251:220], expected[s][0].last)));
      return;
    end
    for (int i = 0; i < found; i++) begin
      beat_t skipped;
      skipped = expected[s].pop_front();
      lost[s]++;
      if (skipped.packet_sent >= loss_until) begin
        fail($sformatf("sink %0d lost serial %0d sent at cycle %0d after the loss window", s,
                       skipped.data[251:220], skipped.sent));
      end
    end
    begin
      beat_t  beat;
      longint start;
      beat  = expected[s].pop_front();
      start = beat.sent > last_error_cycle ? beat.sent : last_error_cycle;
      last_latency[s] = cycle - beat.sent;
      if (cycle - start > worst_latency[s] && !lossy) worst_latency[s] = cycle - start;
      if (!lossy && cycle - start > DELIVERY_BOUND) begin
        fail($sformatf("sink %0d delivered a beat %0d cycles after its send or the last error",
                       s, cycle - start));
      end
    end
    delivered[s]++;
  endtask

  always @(posedge clk) begin
    for (int s = 0; s < SINKS; s++) begin
      if (sink_valid[s] && sink_ready[s]) check_beat(s, sink_data[s], sink_last[s]);
      sink_ready[s] <= $urandom_range(99) < sink_percent[s];
    end
  end

  // ==========================================================================
  // Reset and acceptance checks
  // ==========================================================================
  // Nothing is taken, offered or sent by a chip in reset
  always @(posedge clk) begin
    for (int c = 0; c < CHIPS; c++) begin
      if (!rst_n[c]) begin
        for (int i = 0; i < DRIVERS; i++) begin
          if (DRIVER_CHIP[i] == c && drive_ready[i]) fail($sformatf("chip %0d took a beat in reset", c));
        end
        for (int s = 0; s < SINKS; s++) begin
          if (SINK_CHIP[s] == c && sink_valid[s]) fail($sformatf("chip %0d offered a beat in reset", c));
        end
        for (int d = 0; d < LINES; d++) begin
          if (LINE_SENDER[d] == c && line_tx[d][257]) fail($sformatf("chip %0d sent a beat in reset", c));
        end
      end
    end
  end

  // No error or replay is flagged while the lines are clean
  always @(posedge clk) begin
    if (clean) begin
      for (int c = 0; c < CHIPS; c++) begin
        if (link_err[c][NKR_ERR_LINK_CRC] || link_cnt[c][NKR_CNT_CRC]) begin
          fail($sformatf("%s: chip %0d flagged a CRC error with no fault injected", clean_what, c));
        end
        if (link_err[c][NKR_ERR_REPLAY] || link_cnt[c][NKR_CNT_REPLAY]) begin
          fail($sformatf("%s: chip %0d flagged a replay with no fault injected", clean_what, c));
        end
      end
    end
  end

  // Flushes of the four joined ports: parent dn0, child 0 up, parent dn1,
  // child 1 up
  longint flushes[4];
  longint credit_stalls[2];
  longint frame_waits[2];
  int     avail_min[2];
  int     window_max[2];

  initial begin
    for (int p = 0; p < 4; p++) flushes[p] = 0;
    for (int c = 0; c < 2; c++) begin
      credit_stalls[c] = 0;
      frame_waits[c]   = 0;
      avail_min[c]     = 16;
      window_max[c]    = 0;
    end
  end

  // Detector channel of a child's up port
  task automatic watch_detector(input int c, input bit up, input bit staged0, input bit staged1,
                                input bit busy, input bit go, input int avail, input int window);
    if (!up) return;

    // A staged detector frame that waits only for credit
    if (staged1 && !staged0 && !busy && avail == 0) credit_stalls[c]++;
    if (staged1 && !busy && !go) frame_waits[c]++;
    if (avail < avail_min[c]) avail_min[c] = avail;
    if (window > window_max[c]) window_max[c] = window;
  endtask

  always @(posedge clk) begin
    if (u_parent.u_dn0.rx_flush) flushes[0]++;
    if (u_child0.u_up.rx_flush) flushes[1]++;
    if (u_parent.u_dn1.rx_flush) flushes[2]++;
    if (u_child1.u_up.rx_flush) flushes[3]++;
    watch_detector(0, link_up[CHILD0][0], u_child0.u_up.stage_valid[0],
                   u_child0.u_up.stage_valid[1], u_child0.u_up.tx_busy, u_child0.u_up.go,
                   u_child0.u_up.u_ctl.avail1, u_child0.u_up.u_ctl.outstanding);
    watch_detector(1, link_up[CHILD1][0], u_child1.u_up.stage_valid[0],
                   u_child1.u_up.stage_valid[1], u_child1.u_up.tx_busy, u_child1.u_up.go,
                   u_child1.u_up.u_ctl.avail1, u_child1.u_up.u_ctl.outstanding);
  end

  // ==========================================================================
  // Scenario steps
  // ==========================================================================
  task automatic clocks(input longint count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_up(input string what, input longint since);
    while (!all_up) begin
      @(posedge clk);
      if (cycle - since > UP_BOUND) begin
        fail($sformatf("%s: link not up %0d cycles after the reset", what, UP_BOUND));
        return;
      end
    end
    $display("  %s: links up %0d cycles after the reset", what, cycle - since);
  endtask

  task automatic traffic(input bit on);
    for (int i = 0; i < DRIVERS; i++) drive_on[i] = on;
  endtask

  task automatic set_sinks(input int percent);
    for (int s = 0; s < SINKS; s++) sink_percent[s] = percent;
  endtask

  task automatic drain(input string what);
    longint start;
    start = cycle;
    traffic(1'b0);
    set_sinks(100);
    while (cycle - start < 8000) begin
      bit empty;
      empty = 1'b1;
      for (int s = 0; s < SINKS; s++) if (expected[s].size() != 0) empty = 1'b0;
      for (int i = 0; i < DRIVERS; i++) if (drive_valid[i]) empty = 1'b0;
      if (empty) break;
      @(posedge clk);
    end
    for (int s = 0; s < SINKS; s++) begin
      if (!lossy && expected[s].size() != 0) begin
        fail($sformatf("%s: sink %0d still owes %0d beats after the drain", what, s,
                       expected[s].size()));
      end
      while (lossy && expected[s].size() != 0) begin
        beat_t skipped;
        skipped = expected[s].pop_front();
        lost[s]++;
        if (skipped.packet_sent >= loss_until) begin
          fail($sformatf("%s: sink %0d lost a beat sent at cycle %0d after the loss window",
                         what, s, skipped.sent));
        end
      end
    end
    set_sinks(60);
  endtask

  task automatic clean_lines(input bit on, input string what);
    longint nacks;
    nacks = 0;
    for (int d = 0; d < LINES; d++) nacks += mon_nacks[d];
    if (on) begin
      clean_what  = what;
      clean_nacks = nacks;
    end else if (clean) begin
      $display("  %s: %0d NACKs with clean lines", clean_what, nacks - clean_nacks);
    end
    clean = on;
  endtask

  task automatic faults_off();
    for (int d = 0; d < LINES; d++) begin
      crc_rate[d]     = 0;
      drop_rate[d]    = 0;
      chosen_fault[d] = F_NONE;
    end
  endtask

  // Resets at a falling edge, so the checks at the next rising edge see it
  task automatic reset_chips(input bit parent, input bit child0, input bit child1,
                             input int length);
    @(negedge clk);
    if (parent) rst_n[PARENT] = 1'b0;
    if (child0) rst_n[CHILD0] = 1'b0;
    if (child1) rst_n[CHILD1] = 1'b0;
    for (int s = 0; s < SINKS; s++) if (!rst_n[SINK_CHIP[s]]) sink_open[s] = 1'b0;

    // The clients of a chip in reset are reset too and drop their open packet
    for (int i = 0; i < DRIVERS; i++) begin
      if (!rst_n[DRIVER_CHIP[i]]) begin
        drive_valid[i] = 1'b0;
        beat_index[i]  = packet_len[i];
      end
    end
    clocks(length);
    @(negedge clk);
    for (int c = 0; c < CHIPS; c++) rst_n[c] = 1'b1;
  endtask

  task automatic open_loss();
    lossy      = 1'b1;
    loss_until = 64'h7FFF_FFFF_FFFF_FFFF;
  endtask

  // A client beat offered in the first cycle after the reset ends must be
  // taken once ready rises
  task automatic first_cycle_access(input string what, input int driver);
    longint taken_before;
    taken_before = accepted[driver];
    if (!drive_valid[driver]) begin
      next_beat(driver);
      drive_valid[driver] = 1'b1;
    end
    repeat (4) @(posedge clk);
    if (accepted[driver] <= taken_before) begin
      fail($sformatf("%s: first beat after the reset not taken", what));
    end
  endtask

  function automatic longint flush_count(input int port);
    return flushes[port];
  endfunction

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  task automatic scenario_power_up();
    longint start;
    $display("power-up");
    clocks(4);
    @(negedge clk);
    for (int c = 0; c < CHIPS; c++) rst_n[c] = 1'b1;
    start = cycle;

    // Downward beats offered before the children are up are dropped
    open_loss();
    first_cycle_access("power-up child 0", D_C0_GRAM);
    first_cycle_access("power-up child 1", D_C1_GRAM);
    first_cycle_access("power-up parent", D_INV);
    wait_up("power-up", start);
    loss_until = cycle;
    clean_lines(1'b1, "power-up");
    drain("power-up");
    lossy = 1'b0;

    // One beat on an idle link waits out the frame flush timer
    for (int i = 0; i < DRIVERS; i++) begin
      packet_max[i]    = 1;
      drive_percent[i] = 100;
      drive_on[i]      = 1'b1;
      set_sinks(100);
      @(posedge clk);
      drive_on[i]      = 1'b0;
      drive_percent[i] = 30;
      clocks(400);
      packet_max[i]    = 40;
    end
    $display("  one beat on an idle link delivered after %0d %0d %0d %0d %0d %0d %0d %0d cycles",
             last_latency[0], last_latency[1], last_latency[2], last_latency[3],
             last_latency[4], last_latency[5], last_latency[6], last_latency[7]);

    // Gram and inverse packets close their frame at the last beat, without
    // the idle wait of the detector and layer channels
    for (int s = 0; s < SINKS; s += 2) begin
      if (last_latency[s] + NKR_LINK_FLUSH_CYC - 2 > last_latency[s+1]) begin
        fail($sformatf("sink %0d: one beat took %0d cycles, %0d on the other channel", s,
                       last_latency[s], last_latency[s+1]));
      end
    end
    drain("idle latency");
    clean_lines(1'b0, "");
  endtask

  task automatic scenario_line_rate();
    longint start;
    longint taken       [2];
    longint stalls      [2];
    longint credit_start[2];
    longint wait_start  [2];
    int     driver      [2] = '{D_C0_DET, D_C1_DET};
    $display("line rate: detector frames of five REs from both children over the %0d-cycle hop",
             HOP);
    set_sinks(100);
    foreach (driver[c]) begin
      packet_min[driver[c]]  = 16;
      packet_max[driver[c]]  = 16;
      paced[driver[c]]       = 1'b1;
      pace_rate[driver[c]]   = 80;
      pace_tokens[driver[c]] = 0;
      drive_on[driver[c]]    = 1'b1;
    end
    clean_lines(1'b1, "line rate");
    clocks(2000);
    start = cycle;
    foreach (driver[c]) begin
      taken[c]        = accepted[driver[c]];
      stalls[c]       = stall_cycles[driver[c]];
      credit_start[c] = credit_stalls[c];
      wait_start[c]   = frame_waits[c];
      avail_min[c]    = 16;
      window_max[c]   = 0;
    end
    for (int s = 0; s < SINKS; s++) worst_latency[s] = 0;
    clocks(20000);
    foreach (driver[c]) begin
      real rate;
      rate = real'(accepted[driver[c]] - taken[c]) / real'(cycle - start);
      $display("  child %0d: offered 0.800 beats a cycle, taken %0.3f, client stalls %0d", c, rate,
               stall_cycles[driver[c]] - stalls[c]);
      $display("  child %0d: credit stalls %0d, frame waiting on the line %0d cycles", c,
               credit_stalls[c] - credit_start[c], frame_waits[c] - wait_start[c]);
      $display("  child %0d: credits in use at most %0d of 16, frames outstanding at most %0d of 16",
               c, 16 - avail_min[c], window_max[c]);
      $display("  child %0d: line use %0.1f %%, worst beat latency %0d cycles", c,
               100.0 * rate * 16.0 / 15.0, worst_latency[1+2*c]);
      if (rate < 0.795) fail($sformatf("child %0d detector rate %0.3f below 0.800", c, rate));
      if (credit_stalls[c] != credit_start[c]) fail($sformatf("child %0d stalled on credit", c));
    end

    // One corrupted frame at line rate gives the replay cost
    begin
      longint worst_before;
      worst_before     = worst_latency[1];
      worst_latency[1] = 0;
      clean_lines(1'b0, "");
      last_error_cycle = 0;
      chosen_fault[1]  = F_PAYLOAD;
      chosen_skip[1]   = 0;
      clocks(3000);
      $display("  replay: worst beat latency %0d cycles after one corrupted frame, %0d without",
               worst_latency[1], worst_before);
    end
    foreach (driver[c]) begin
      paced[driver[c]]      = 1'b0;
      drive_on[driver[c]]   = 1'b0;
      packet_min[driver[c]] = 1;
      packet_max[driver[c]] = 40;
    end
    drain("line rate");
  endtask

  task automatic scenario_random(input longint length);
    longint start;
    $display("random traffic with CRC errors and dropped control beats");
    for (int d = 0; d < LINES; d++) begin
      crc_rate[d]  = 700;
      drop_rate[d] = 20;
    end
    for (int s = 0; s < SINKS; s++) worst_latency[s] = 0;
    traffic(1'b1);
    start = cycle;
    while (cycle - start < length) begin
      if ($urandom_range(999) == 0) begin
        for (int s = 0; s < SINKS; s++) sink_percent[s] = $urandom_range(100, 20);
      end
      @(posedge clk);
    end
    faults_off();
    drain("random");
    $display("  faults on the lines %0d %0d %0d %0d", fault_count[0], fault_count[1],
             fault_count[2], fault_count[3]);
    $display("  worst latency after send or error %0d %0d %0d %0d %0d %0d %0d %0d",
             worst_latency[0], worst_latency[1], worst_latency[2], worst_latency[3],
             worst_latency[4], worst_latency[5], worst_latency[6], worst_latency[7]);
  endtask

  task automatic scenario_chosen();
    fault_e kinds[4] = '{F_HEADER, F_PAYLOAD, F_CONTROL, F_DROP};
    $display("chosen faults on header, payload and control beats");
    traffic(1'b1);
    foreach (kinds[k]) begin
      for (int d = 0; d < LINES; d++) begin
        chosen_fault[d] = kinds[k];
        chosen_skip[d]  = $urandom_range(5);
      end
      clocks(1500);
      for (int d = 0; d < LINES; d++) begin
        if (chosen_fault[d] != F_NONE) begin
          $display("  %s on line %0d found no beat to hit", kinds[k].name(), d);
          chosen_fault[d] = F_NONE;
        end
      end
    end
    drain("chosen");
  endtask

  // L1: one chip reset alone in mid-traffic, its partners' sequence far
  // from zero. Both ends of each affected link flush once (the reset end
  // when it records its partner), and a child reset leaves the other
  // child's link alone.
  task automatic scenario_reset_one(input int chip, input string what);
    longint flushes_before[4];
    longint start;
    int     expect_flush[4];
    $display("%s", what);
    traffic(1'b1);
    clocks(6000 + $urandom_range(300));
    $display("  partner next sequence %0d before the reset",
             chip == PARENT ? u_child0.u_up.u_ctl.ctl_next_q :
             chip == CHILD0 ? u_parent.u_dn0.u_ctl.ctl_next_q : u_parent.u_dn1.u_ctl.ctl_next_q);
    for (int p = 0; p < 4; p++) flushes_before[p] = flush_count(p);
    expect_flush = chip == PARENT ? '{1, 1, 1, 1} : chip == CHILD0 ? '{1, 1, 0, 0} : '{0, 0, 1, 1};
    traffic(1'b0);
    open_loss();
    reset_chips(chip == PARENT, chip == CHILD0, chip == CHILD1, 10);
    start = cycle;
    first_cycle_access(what, chip == PARENT ? D_INV : chip == CHILD0 ? D_C0_GRAM : D_C1_GRAM);
    traffic(1'b1);
    wait_up(what, start);
    loss_until = cycle;
    for (int p = 0; p < 4; p++) begin
      if (flush_count(p) - flushes_before[p] != expect_flush[p]) begin
        fail($sformatf("%s: port %0d flushed %0d times, expected %0d", what, p,
                       flush_count(p) - flushes_before[p], expect_flush[p]));
      end
    end
    clocks(3000);
    drain(what);
    lossy = 1'b0;
  endtask

  // Reset of one end while the INIT exchange is in flight
  task automatic scenario_reset_in_init(input int chip, input string what);
    longint start;
    $display("%s", what);
    open_loss();
    traffic(1'b1);
    reset_chips(1'b1, 1'b1, 1'b1, 5);
    start = cycle;
    while ((chip == PARENT ? link_state[PARENT][3:2] : link_state[chip][1:0]) != NKR_LINK_S_SYNC) begin
      @(posedge clk);
      if (cycle - start > UP_BOUND) break;
    end
    clocks($urandom_range(60));
    reset_chips(chip == PARENT, chip == CHILD0, chip == CHILD1, 3);
    start = cycle;
    wait_up(what, start);
    loss_until = cycle;
    clocks(3000);
    drain(what);
    lossy = 1'b0;
  endtask

  // L2: a chip reset twice within one round trip while its partner leaves
  // reset
  task automatic scenario_double_reset();
    longint start;
    $display("L2 double reset within one round trip");
    open_loss();
    traffic(1'b1);
    reset_chips(1'b1, 1'b1, 1'b1, 5);
    while (link_state[CHILD0][1:0] == NKR_LINK_S_QUIET) @(posedge clk);
    clocks($urandom_range(40));
    reset_chips(1'b0, 1'b1, 1'b0, 2);
    clocks(30 + $urandom_range(40));
    reset_chips(1'b0, 1'b1, 1'b0, 2);
    start = cycle;
    wait_up("L2", start);
    loss_until = cycle;
    clocks(3000);
    drain("L2");
    lossy = 1'b0;
  endtask

  // L3: a chip reset while its partner is idle
  task automatic scenario_idle_reset();
    longint start;
    $display("L3 reset with an idle partner");
    traffic(1'b0);
    clocks(500);
    open_loss();
    reset_chips(1'b0, 1'b0, 1'b1, 10);
    start = cycle;
    wait_up("L3", start);
    loss_until = cycle;
    traffic(1'b1);
    clocks(2000);
    drain("L3");
    lossy = 1'b0;
  endtask

  // L4: frames on the line across the reset of their transmitter
  task automatic scenario_reset_in_flight();
    longint start;
    $display("L4 transmitter reset with frames in flight");
    set_sinks(100);
    traffic(1'b1);
    clocks(3000);
    open_loss();
    while (!(line_tx[3][257] && line_tx[3][256])) @(posedge clk);
    clocks(HOP / 2);
    reset_chips(1'b0, 1'b0, 1'b1, 2);
    start = cycle;
    traffic(1'b1);
    wait_up("L4", start);
    loss_until = cycle;
    clocks(3000);
    drain("L4");
    lossy = 1'b0;
  endtask

  // A session flush while the parent's client is slow cuts the packets
  // being read out of its receive buffers. Each must end with last.
  task automatic scenario_flush_cut();
    longint cuts_before;
    longint start;
    $display("flush in mid-packet at the parent, child 0 reset");
    packet_min[D_C0_GRAM] = 40;
    packet_max[D_C0_GRAM] = 40;
    packet_min[D_C0_DET]  = 40;
    packet_max[D_C0_DET]  = 40;
    sink_percent[0]       = 5;
    sink_percent[1]       = 5;

    // The slow sinks exceed the delivery bound on purpose
    open_loss();
    traffic(1'b1);
    clocks(3000);
    cuts_before = cut_packets[0] + cut_packets[1];
    reset_chips(1'b0, 1'b1, 1'b0, 10);
    start = cycle;
    wait_up("flush in mid-packet", start);
    loss_until = cycle;
    set_sinks(60);
    clocks(2000);
    drain("flush in mid-packet");
    lossy = 1'b0;
    $display("  packets cut by the flush and ended with last: %0d",
             cut_packets[0] + cut_packets[1] - cuts_before);
    if (cut_packets[0] + cut_packets[1] == cuts_before) begin
      fail("flush in mid-packet: no packet was cut, so the case was not reached");
    end
    packet_min[D_C0_GRAM] = 1;
    packet_max[D_C0_GRAM] = 40;
    packet_min[D_C0_DET]  = 1;
    packet_max[D_C0_DET]  = 40;
  endtask

  // A child held in reset must not hold the downward streams, which the
  // parent's own clients share.
  localparam longint LOST_STALL_BOUND = 1024;
  longint down_reports[CHIPS];

  initial for (int c = 0; c < CHIPS; c++) down_reports[c] = 0;

  always @(posedge clk) begin
    for (int c = 0; c < CHIPS; c++) if (link_err[c][NKR_ERR_LINK_DOWN]) down_reports[c]++;
  end

  task automatic scenario_lost_child();
    longint lost_before[2];
    longint down_before;
    longint start;
    $display("child 1 held in reset for 8000 cycles under heavy downward traffic");

    // Both channels together stay below the line rate, so neither starves
    drive_percent[D_INV] = 45;
    drive_percent[D_DL]  = 45;
    set_sinks(100);
    traffic(1'b1);
    clocks(2000);
    lost_before[0]           = lost[S_C0_INV];
    lost_before[1]           = lost[S_C0_INV+1];
    down_before              = down_reports[PARENT];
    stall_run_max[D_INV]     = 0;
    stall_run_max[D_DL]      = 0;
    open_loss();
    reset_chips(1'b0, 1'b0, 1'b1, 8000);
    start = cycle;
    wait_up("lost child", start);
    loss_until = cycle;
    clocks(2000);
    drain("lost child");
    lossy = 1'b0;
    $display("  longest stall of the inverse and layer streams %0d and %0d cycles",
             stall_run_max[D_INV], stall_run_max[D_DL]);
    $display("  beats lost at child 1: %0d %0d, at child 0: %0d %0d", lost[S_C1_INV],
             lost[S_C1_INV+1], lost[S_C0_INV] - lost_before[0], lost[S_C0_INV+1] - lost_before[1]);
    if (stall_run_max[D_INV] > LOST_STALL_BOUND || stall_run_max[D_DL] > LOST_STALL_BOUND) begin
      fail($sformatf("lost child: downward stream stalled longer than %0d cycles",
                     LOST_STALL_BOUND));
    end
    if (lost[S_C0_INV] != lost_before[0] || lost[S_C0_INV+1] != lost_before[1]) begin
      fail("lost child: child 0 lost downward beats");
    end
    if (down_reports[PARENT] == down_before) fail("lost child: the parent reported no link down");
    drive_percent[D_INV] = 30;
    drive_percent[D_DL]  = 30;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_link: seed %0d, hop %0d cycles, RAM macros %0d", seed, HOP, TB_MACROS);

    scenario_power_up();
    scenario_line_rate();
    scenario_random(60000);
    scenario_chosen();
    scenario_reset_one(CHILD0, "L1 child 0 reset alone in mid-traffic");
    scenario_reset_one(PARENT, "L1 parent reset alone in mid-traffic");
    scenario_reset_one(CHILD1, "L1 child 1 reset alone in mid-traffic");
    scenario_reset_in_init(CHILD0, "child 0 reset during INIT");
    scenario_reset_in_init(PARENT, "parent reset during INIT");
    scenario_double_reset();
    scenario_idle_reset();
    scenario_reset_in_flight();
    scenario_flush_cut();
    scenario_lost_child();

    for (int s = 0; s < SINKS; s++) begin
      $display("  sink %0d: %0d beats sent, %0d delivered, %0d lost in reset windows, %0d packets cut",
               s, accepted[SINK_SOURCE[s]], delivered[s], lost[s], cut_packets[s]);
    end
    $display("  units checked on the lines: %0d %0d %0d %0d", mon_units[0], mon_units[1],
             mon_units[2], mon_units[3]);
    if (errors == 0) $display("PASS tb_link");
    else $display("FAIL tb_link: %0d errors, first: %s", errors, first_error);
    $finish;
  end

  initial begin
    #10ms;
    $display("FAIL tb_link: timeout");
    $finish;
  end

endmodule

// ============================================================================
// nkr_inv_emit.v  Inverse bundle buffers and the inverse beat stream
// ============================================================================
// Two buffers: one is sent while the next is filled. Jobs keep the bundle
// order, so a tag-only bundle never passes a bundle still in the pipeline.

module nkr_inv_emit #(
    parameter N     = 16,
    parameter MU_W  = 20,
    parameter ROW_W = 4
) (
    input clk,
    input rst_n,

    // Jobs in bundle order
    input         job_valid,
    output        job_ready,
    input         job_skip,
    input  [18:0] job_gen,
    input  [ 7:0] job_bundle,
    input  [43:0] job_snap,
    input  [15:0] job_flags,

    // Buffer fill
    output [ 1:0] buf_free,
    input         pass_start,
    input         pass_buf,
    input  [15:0] pass_flags,
    input  [ 2:0] pass_inv_flags,
    input         pass_suppress,
    input  [18:0] pass_gen,
    input  [ 7:0] pass_bundle,
    input  [43:0] pass_snap,
    input  [15:0] pass_noise,

    input                mu_valid,
    input [   ROW_W-1:0] mu_row,
    input [2*MU_W*N-1:0] mu_data,

    input             fld_valid,
    input [ROW_W-1:0] fld_row,
    input [      4:0] fld_csh,
    input [      6:0] fld_gsh,
    input [      5:0] fld_wsh,
    input [     23:0] fld_beta,
    input [     23:0] fld_bias,
    input [     15:0] fld_sinr,

    // Inverse beat stream
    output         inv_wgen_valid,
    input          wgen_inv_ready,
    output [255:0] inv_wgen_data,
    output         inv_wgen_last,

    // Error pulses
    output reg err_zf_ill,
    output reg err_mmse_sing
);

  `include "nkr_defs.vh"

  localparam WORD_W = 2 * MU_W;
  localparam WORDS = NKR_TREE_W / WORD_W;
  localparam ROW_BEATS = (N + WORDS - 1) / WORDS;
  localparam FIELD_BEATS = (N + 2) / 3;
  localparam BANK_W = WORDS * WORD_W;
  localparam MU_ADDR_W = ROW_W + 1;
  localparam JOB_W = 1 + 19 + 8 + 44 + 16;
  localparam FLD_W = NKR_IB_FIELD_W;
  localparam OF_DEPTH = 4;
  localparam RB_W = (ROW_BEATS > 1) ? $clog2(ROW_BEATS) : 1;
  localparam FB_W = (FIELD_BEATS > 1) ? $clog2(FIELD_BEATS) : 1;
  localparam integer LAST_ROW_I = N - 1;
  localparam integer LAST_FB_I = FIELD_BEATS - 1;
  localparam integer LAST_PART_I = ROW_BEATS - 1;
  localparam integer N_I = N;
  localparam integer ROOM_I = OF_DEPTH - 2;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_I[ROW_W-1:0];
  localparam [FB_W-1:0] LAST_FB = LAST_FB_I[FB_W-1:0];
  localparam [RB_W-1:0] LAST_PART = LAST_PART_I[RB_W-1:0];
  localparam [4:0] N_ROWS = N_I[4:0];
  localparam [3:0] OF_ROOM = ROOM_I[3:0];

  // --------------------------------------------------------------------------
  // Job queue
  // --------------------------------------------------------------------------
  wire             jq_valid;
  wire             jq_pop;
  wire [JOB_W-1:0] jq_data;
  // The queue is sized to the bundles in flight, its fill is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      3:0] jq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  nkr_fifo #(
      .WIDTH (JOB_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_jobs (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(job_valid),
      .wr_ready(job_ready),
      .wr_data ({job_skip, job_gen, job_bundle, job_snap, job_flags}),
      .rd_valid(jq_valid),
      .rd_ready(jq_pop),
      .rd_data (jq_data),
      .count   (jq_count)
  );

  wire jq_skip;
  wire [18:0] jq_gen;
  wire [7:0] jq_bundle;
  wire [43:0] jq_snap;
  wire [15:0] jq_flags;

  assign {jq_skip, jq_gen, jq_bundle, jq_snap, jq_flags} = jq_data;

  // --------------------------------------------------------------------------
  // Buffers: tag facts, fields in registers, mu rows in RAM banks
  // --------------------------------------------------------------------------
  reg [1:0] bf_busy_q;
  reg [1:0] bf_ready_q;
  reg [4:0] bf_rows_q[0:1];
  reg [15:0] bf_flags_q[0:1];
  reg [2:0] bf_inv_flags_q[0:1];
  reg bf_suppress_q[0:1];
  reg [18:0] bf_gen_q[0:1];
  reg [7:0] bf_bundle_q[0:1];
  reg [43:0] bf_snap_q[0:1];
  reg [15:0] bf_noise_q[0:1];
  reg [FLD_W-1:0] bf_fld_q[0:1][0:N-1];
  reg fill_buf_q;
  wire em_release;
  reg em_buf_q;

  // A pass waits until every field row of the last pass is in, because
  // fill_buf_q steers all field rows to one buffer
  wire fill_open = bf_busy_q[fill_buf_q] && !bf_ready_q[fill_buf_q];

  assign buf_free = ~bf_busy_q & {2{!fill_open}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_busy_q <= 2'b00;
      bf_ready_q <= 2'b00;
      fill_buf_q <= 1'b0;
      bf_rows_q[0] <= 5'd0;
      bf_rows_q[1] <= 5'd0;
    end else begin
      if (pass_start) begin
        bf_busy_q[pass_buf]  <= 1'b1;
        bf_ready_q[pass_buf] <= 1'b0;
        bf_rows_q[pass_buf]  <= 5'd0;
        fill_buf_q           <= pass_buf;
      end
      if (fld_valid) begin
        bf_rows_q[fill_buf_q] <= bf_rows_q[fill_buf_q] + 1'b1;
        if (fld_row == LAST_ROW) bf_ready_q[fill_buf_q] <= 1'b1;
      end
      if (em_release) begin
        bf_busy_q[em_buf_q]  <= 1'b0;
        bf_ready_q[em_buf_q] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pass_start) begin
      bf_flags_q[pass_buf]     <= pass_flags;
      bf_inv_flags_q[pass_buf] <= pass_inv_flags;
      bf_suppress_q[pass_buf]  <= pass_suppress;
      bf_gen_q[pass_buf]       <= pass_gen;
      bf_bundle_q[pass_buf]    <= pass_bundle;
      bf_snap_q[pass_buf]      <= pass_snap;
      bf_noise_q[pass_buf]     <= pass_noise;
    end
    if (fld_valid) begin
      bf_fld_q[fill_buf_q][fld_row] <= {
        3'd0, fld_sinr, fld_bias, fld_beta, fld_wsh, fld_gsh, fld_csh
      };
    end
  end

  wire [RB_W-1:0] mu_rd_bank;
  wire [MU_ADDR_W-1:0] mu_rd_addr;
  wire mu_rd_en;
  wire [BANK_W-1:0] mu_rd_data[0:ROW_BEATS-1];

  genvar gb;
  generate
    for (gb = 0; gb < ROW_BEATS; gb = gb + 1) begin : g_bank
      wire [BANK_W-1:0] bank_wr;
      if ((gb + 1) * WORDS <= N) begin : g_full
        assign bank_wr = mu_data[gb*BANK_W+:BANK_W];
      end else begin : g_part
        assign bank_wr = {
          {(BANK_W - (N - gb * WORDS) * WORD_W) {1'b0}}, mu_data[gb*BANK_W+:(N-gb*WORDS)*WORD_W]
        };
      end

      nkr_ram_1r1w #(
          .WIDTH (BANK_W),
          .DEPTH (2 * N),
          .ADDR_W(MU_ADDR_W)
      ) u_mu (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (mu_valid),
          .wr_addr({fill_buf_q, mu_row}),
          .wr_data(bank_wr),
          .rd_en  (mu_rd_en && (mu_rd_bank == gb)),
          .rd_addr(mu_rd_addr),
          .rd_data(mu_rd_data[gb])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Emitter: issue a beat, form it one cycle later into the output FIFO
  // --------------------------------------------------------------------------
  localparam [1:0] EM_IDLE = 2'd0;
  localparam [1:0] EM_FIELD = 2'd1;
  localparam [1:0] EM_MU = 2'd2;
  localparam [1:0] EM_HOLD = 2'd3;

  reg [1:0] em_state_q;
  reg [FB_W-1:0] em_fbeat_q;
  reg [ROW_W-1:0] em_row_q;
  reg [RB_W-1:0] em_part_q;

  // The issue rule keeps two entries free, so a formed beat always fits
  /* verilator lint_off UNUSEDSIGNAL */
  wire of_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] of_count;
  reg form_valid_q;
  wire em_room = ({1'b0, of_count} + {3'd0, form_valid_q}) <= OF_ROOM;

  wire em_body = jq_valid && !jq_skip;
  wire em_started = bf_busy_q[em_buf_q];
  wire em_supp = bf_suppress_q[em_buf_q];
  wire [4:0] em_fld_top = 5'd3 * {{(5 - FB_W) {1'b0}}, em_fbeat_q} + 5'd3;
  wire [4:0] em_fld_need = (em_fld_top > N_ROWS) ? N_ROWS : em_fld_top;

  wire em_issue_skip = (em_state_q == EM_IDLE) && jq_valid && jq_skip && em_room;
  wire em_issue_tag = (em_state_q == EM_IDLE) && em_body && em_started && em_room;
  wire em_issue_fld = (em_state_q == EM_FIELD) && em_room && (bf_rows_q[em_buf_q] >= em_fld_need);
  wire em_issue_mu = (em_state_q == EM_MU) && em_room;
  wire em_last_fld = (em_fbeat_q == LAST_FB);
  wire em_last_mu = (em_row_q == LAST_ROW) && (em_part_q == LAST_PART);

  // A suppressed bundle's buffer is held until its fill completes
  assign em_release = ((em_state_q == EM_MU) && em_issue_mu && em_last_mu) ||
      ((em_state_q == EM_HOLD) && bf_ready_q[em_buf_q]);
  assign jq_pop = em_issue_skip || em_release;
  assign mu_rd_en = em_issue_mu;
  assign mu_rd_bank = em_part_q;
  assign mu_rd_addr = {em_buf_q, em_row_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_state_q <= EM_IDLE;
      em_fbeat_q <= {FB_W{1'b0}};
      em_row_q   <= {ROW_W{1'b0}};
      em_part_q  <= {RB_W{1'b0}};
      em_buf_q   <= 1'b0;
    end else begin
      case (em_state_q)
        EM_IDLE: begin
          if (em_issue_tag) begin
            em_state_q <= em_supp ? EM_HOLD : EM_FIELD;
            em_fbeat_q <= {FB_W{1'b0}};
          end
        end
        EM_FIELD: begin
          if (em_issue_fld) begin
            em_fbeat_q <= em_fbeat_q + 1'b1;
            if (em_last_fld) begin
              em_state_q <= EM_MU;
              em_row_q   <= {ROW_W{1'b0}};
              em_part_q  <= {RB_W{1'b0}};
            end
          end
        end
        EM_MU: begin
          if (em_issue_mu) begin
            if (em_part_q == LAST_PART) begin
              em_part_q <= {RB_W{1'b0}};
              em_row_q  <= em_row_q + 1'b1;
            end else begin
              em_part_q <= em_part_q + 1'b1;
            end
            if (em_last_mu) begin
              em_state_q <= EM_IDLE;
              em_buf_q   <= !em_buf_q;
            end
          end
        end
        EM_HOLD: begin
          if (bf_ready_q[em_buf_q]) begin
            em_state_q <= EM_IDLE;
            em_buf_q   <= !em_buf_q;
          end
        end
        default: em_state_q <= EM_IDLE;
      endcase
    end
  end

  // Beat contents chosen at issue, mu words taken from the RAM at form
  localparam [1:0] FK_TAG = 2'd0;
  localparam [1:0] FK_FIELD = 2'd1;
  localparam [1:0] FK_MU = 2'd2;

  reg [1:0] form_kind_q;
  reg [255:0] form_beat_q;
  reg form_last_q;
  reg [RB_W-1:0] form_part_q;
  reg [1:0] form_err_q;
  reg [255:0] em_tag_beat;
  reg [255:0] em_fld_beat;
  integer fr;

  always @(*) begin
    em_tag_beat = 256'd0;
    if (em_issue_skip) begin
      em_tag_beat[NKR_BT_GEN_LSB+:NKR_GEN_W]       = jq_gen;
      em_tag_beat[NKR_BT_BUNDLE_LSB+:NKR_BUNDLE_W] = jq_bundle;
      em_tag_beat[NKR_BT_SNAP_LSB+:NKR_SNAP_W]     = jq_snap;
      em_tag_beat[NKR_BT_FLAGS_LSB+:NKR_BF_W]      = jq_flags;
    end else begin
      em_tag_beat[NKR_BT_GEN_LSB+:NKR_GEN_W] = bf_gen_q[em_buf_q];
      em_tag_beat[NKR_BT_BUNDLE_LSB+:NKR_BUNDLE_W] = bf_bundle_q[em_buf_q];
      em_tag_beat[NKR_BT_SNAP_LSB+:NKR_SNAP_W] = bf_snap_q[em_buf_q];
      // A suppressed bundle carries only the received flags and INVALID
      em_tag_beat[NKR_BT_FLAGS_LSB+:NKR_BF_W]      = em_supp ?
          (bf_flags_q[em_buf_q] | (16'd1 << NKR_BF_INVALID)) : (bf_flags_q[em_buf_q] |
          ({13'd0, bf_inv_flags_q[em_buf_q]} << NKR_BF_ILL_COND));
      em_tag_beat[NKR_BT_NOISE_LSB+:16] = em_supp ? 16'd0 : bf_noise_q[em_buf_q];
    end
    em_fld_beat = 256'd0;
    for (fr = 0; fr < 3; fr = fr + 1) begin
      if (3 * $signed({1'b0, em_fbeat_q}) + fr < N) begin
        em_fld_beat[fr*FLD_W+:FLD_W] = bf_fld_q[em_buf_q][3*$signed({1'b0, em_fbeat_q})+fr];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form_valid_q <= 1'b0;
    end else begin
      form_valid_q <= em_issue_skip || em_issue_tag || em_issue_fld || em_issue_mu;
    end
  end

  always @(posedge clk) begin
    form_kind_q <= em_issue_mu ? FK_MU : (em_issue_fld ? FK_FIELD : FK_TAG);
    form_beat_q <= em_issue_fld ? em_fld_beat : em_tag_beat;
    form_last_q <= em_issue_skip || (em_issue_tag && em_supp) || (em_issue_mu && em_last_mu);
    form_part_q <= em_part_q;
    form_err_q  <= (em_issue_tag && !em_supp) ? bf_inv_flags_q[em_buf_q][1:0] : 2'b00;
  end

  wire [255:0] form_mu_beat = {{(256 - BANK_W) {1'b0}}, mu_rd_data[form_part_q]};
  wire [255:0] form_beat = (form_kind_q == FK_MU) ? form_mu_beat : form_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_zf_ill    <= 1'b0;
      err_mmse_sing <= 1'b0;
    end else begin
      err_zf_ill    <= form_valid_q && form_err_q[0];
      err_mmse_sing <= form_valid_q && form_err_q[1];
    end
  end

  // --------------------------------------------------------------------------
  // Output FIFO
  // --------------------------------------------------------------------------
  nkr_fifo #(
      .WIDTH (257),
      .DEPTH (OF_DEPTH),
      .ADDR_W(2)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(form_valid_q),
      .wr_ready(of_ready),
      .wr_data ({form_last_q, form_beat}),
      .rd_valid(inv_wgen_valid),
      .rd_ready(wgen_inv_ready),
      .rd_data ({inv_wgen_last, inv_wgen_data}),
      .count   (of_count)
  );

endmodule

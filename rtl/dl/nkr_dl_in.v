// ============================================================================
// nkr_dl_in.v  Downlink intake, generation binding and bundle index
// ============================================================================

module nkr_dl_in #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input                             clk,
    input                             rst_n,
    input                             cfg_root,
    input                             cfg_dl_en,
    input      [                 1:0] cfg_child_en,
    input                             dl_in_tvalid,
    output                            dl_in_tready,
    input      [      NKR_BEAT_W-1:0] dl_in_tdata,
    input      [NKR_DL_IN_USER_W-1:0] dl_in_tuser,
    input                             dl_in_tlast,
    input                             lnk_up_dl_valid,
    output                            dl_up_dl_ready,
    input      [      NKR_TREE_W-1:0] lnk_up_dl_data,
    input                             lnk_up_dl_last,
    output                            dl_dn_valid,
    input                             lnk_dn_dl_ready,
    output     [      NKR_TREE_W-1:0] dl_dn_data,
    output                            dl_dn_last,
    input                             ing_pil_valid,
    input                             ing_pil_last,
    input      [       NKR_TAG_W-1:0] ing_pil_tag,
    input      [    NKR_BUNDLE_W-1:0] ing_pil_bundle,
    input                             ing_pil_bundle_last,
    input      [      NKR_SNAP_W-1:0] ing_pil_snap,
    output reg                        dl_pin_bind_valid,
    output reg                        dl_pin_bind_ctx,
    output reg [       NKR_GEN_W-1:0] dl_pin_bind_gen,
    input                             wst_pin_bind_done,
    input                             wst_pin_bind_ok,
    input      [      NKR_SNAP_W-1:0] wst_pin_bind_snap,
    input                             dl_pin_release_valid,
    input                             dl_pin_release_ctx,
    output                            dl_rec_valid,
    input                             dl_rec_ready,
    output     [      NKR_BEAT_W-1:0] dl_rec_data,
    output     [       NKR_TAG_W-1:0] dl_rec_tag,
    output     [   NKR_DL_FLAG_W-1:0] dl_rec_flags,
    output                            dl_rec_first,
    output                            dl_rec_last,
    output                            dl_rec_bound,
    output                            dl_rec_ctx,
    output     [       NKR_GEN_W-1:0] dl_rec_gen,
    output     [    NKR_BUNDLE_W-1:0] dl_rec_bundle,
    output     [         NKR_K_W-1:0] dl_rec_layers,
    output                            dl_in_accept,
    output                            dl_in_no_weights,
    output                            dl_in_bad_frame
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // ==========================================================================
  // Fields
  // ==========================================================================
  // Layer frame header beat, followed by the low and high halves of the RE
  localparam DLF_TAG_LSB = 0;
  localparam DLF_GEN_LSB = 31;
  localparam DLF_GEN_VALID = 50;
  localparam DLF_SYM_LAST = 51;
  localparam DLF_USED_W = 52;
  localparam HALF_W = NKR_BEAT_W / 2;

  // floor(sc / 12) = (sc * 2731) >> 15, exact for every 12-bit subcarrier
  localparam [11:0] SC_DIV_MULT = 12'd2731;
  localparam SC_DIV_SHIFT = 15;
  localparam SC_PROD_W = NKR_SC_W + 12;

  localparam [1:0] BIND_IDLE = 2'd0;
  localparam [1:0] BIND_ASK = 2'd1;
  localparam [1:0] BIND_WAIT = 2'd2;

  // Downlink output flags
  localparam DL_FL_NO_WEIGHTS = 0;
  localparam DL_FL_GEN_MISM = 2;
  localparam DL_FL_FRAMING = 4;
  localparam [NKR_DL_FLAG_W-1:0] FLAGS_NONE = {NKR_DL_FLAG_W{1'b0}};

  // Bundle layout of a snapshot: last bundle index and the PRB shift of P
  function [NKR_BUNDLE_W+1:0] nkr_layout;
    input [NKR_SNAP_W-1:0] snap;
    reg [1:0] shift;
    reg [NKR_PRB_W-1:0] count;
    reg [NKR_PRB_W-1:0] bundles;
    begin
      shift = snap[NKR_SNAP_P_LSB+2] ? 2'd2 : (snap[NKR_SNAP_P_LSB+1] ? 2'd1 : 2'd0);
      count = snap[NKR_SNAP_COUNT_LSB+:NKR_PRB_W];
      bundles = count >> shift;
      nkr_layout = {
        shift, (bundles > 9'd1) ? bundles[NKR_BUNDLE_W-1:0] - 8'd1 : {NKR_BUNDLE_W{1'b0}}
      };
    end
  endfunction

  // The configuration is registered, so no input reaches a ready output in
  // the same cycle
  reg       dl_up_q;
  reg       dl_root_q;
  reg       dl_en_q;
  reg [1:0] dl_child_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_up_q       <= 1'b0;
      dl_root_q     <= 1'b0;
      dl_en_q       <= 1'b0;
      dl_child_en_q <= 2'b00;
    end else begin
      dl_up_q       <= 1'b1;
      dl_root_q     <= cfg_root;
      dl_en_q       <= cfg_dl_en;
      dl_child_en_q <= cfg_child_en;
    end
  end

  // ==========================================================================
  // Newest completed pilot generation (root)
  // ==========================================================================
  reg                     dl_pil_end_q;
  reg  [NKR_BUNDLE_W-1:0] dl_pil_bundle_q;
  reg  [NKR_BUNDLE_W-1:0] dl_pil_last_bundle_q;
  reg  [   NKR_GEN_W-1:0] dl_pil_gen_q;
  reg                     dl_have_gen_q;
  reg  [   NKR_GEN_W-1:0] dl_newest_gen_q;

  wire [NKR_BUNDLE_W+1:0] dl_pil_layout = nkr_layout(ing_pil_snap);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_pil_end_q    <= 1'b0;
      dl_have_gen_q   <= 1'b0;
      dl_newest_gen_q <= {NKR_GEN_W{1'b0}};
    end else begin
      dl_pil_end_q <= ing_pil_valid && ing_pil_last && ing_pil_bundle_last;
      if (dl_pil_end_q && dl_pil_bundle_q == dl_pil_last_bundle_q) begin
        dl_have_gen_q   <= 1'b1;
        dl_newest_gen_q <= dl_pil_gen_q;
      end
    end
  end

  always @(posedge clk) begin
    if (ing_pil_valid) begin
      dl_pil_bundle_q      <= ing_pil_bundle;
      dl_pil_last_bundle_q <= dl_pil_layout[NKR_BUNDLE_W-1:0];
      dl_pil_gen_q         <= ing_pil_tag[NKR_GEN_W-1:0];
    end
  end

  // ==========================================================================
  // Intake: AXI-S at the root, layer frames from the parent elsewhere
  // ==========================================================================
  reg                   dl_r0_valid_q;
  reg  [NKR_BEAT_W-1:0] dl_r0_data_q;
  reg  [ NKR_TAG_W-1:0] dl_r0_tag_q;
  reg                   dl_r0_last_q;
  reg  [ NKR_GEN_W-1:0] dl_r0_gen_q;
  reg                   dl_r0_gen_valid_q;
  wire                  dl_r0_move;
  wire                  dl_r0_free = !dl_r0_valid_q || dl_r0_move;

  // Frame assembly
  reg  [           1:0] dl_fr_beat_q;
  reg                   dl_fr_skip_q;
  reg  [DLF_USED_W-1:0] dl_fr_head_q;
  reg  [    HALF_W-1:0] dl_fr_low_q;

  wire                  dl_fr_final = dl_fr_beat_q == 2'd2 && !dl_fr_skip_q;
  wire                  dl_lnk_on = dl_up_q && dl_en_q && !dl_root_q;

  assign dl_up_dl_ready = dl_lnk_on && (!dl_fr_final || dl_r0_free);

  // A frame that is not exactly three beats long is dropped whole. A link
  // flush ends a cut packet with its last flag, so the next frame is aligned.
  wire dl_lnk_fire = lnk_up_dl_valid && dl_up_dl_ready;
  wire dl_lnk_re = dl_lnk_fire && dl_fr_final && lnk_up_dl_last;
  wire dl_fr_short = dl_lnk_fire && !dl_fr_skip_q && !dl_fr_final && lnk_up_dl_last;
  wire dl_fr_long = dl_lnk_fire && dl_fr_final && !lnk_up_dl_last;

  assign dl_in_bad_frame = dl_fr_short || dl_fr_long;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_fr_beat_q <= 2'd0;
      dl_fr_skip_q <= 1'b0;
    end else if (dl_lnk_fire) begin
      dl_fr_beat_q <= (dl_fr_final || dl_fr_skip_q || lnk_up_dl_last) ? 2'd0 : dl_fr_beat_q + 2'd1;
      if (dl_fr_long) begin
        dl_fr_skip_q <= 1'b1;
      end else if (lnk_up_dl_last) begin
        dl_fr_skip_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (dl_lnk_fire && dl_fr_beat_q == 2'd0) begin
      dl_fr_head_q <= lnk_up_dl_data[DLF_USED_W-1:0];
    end
    if (dl_lnk_fire && dl_fr_beat_q == 2'd1) begin
      dl_fr_low_q <= lnk_up_dl_data[HALF_W-1:0];
    end
  end

  // Root intake
  assign dl_in_tready = dl_up_q && dl_en_q && dl_root_q && dl_r0_free;

  wire dl_axi_re = dl_in_tvalid && dl_in_tready;
  wire dl_take = dl_axi_re || dl_lnk_re;

  assign dl_in_accept = dl_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_r0_valid_q <= 1'b0;
    end else if (dl_take) begin
      dl_r0_valid_q <= 1'b1;
    end else if (dl_r0_move) begin
      dl_r0_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dl_axi_re) begin
      dl_r0_data_q      <= dl_in_tdata;
      dl_r0_tag_q       <= dl_in_tuser[NKR_TAG_W-1:0];
      dl_r0_last_q      <= dl_in_tlast;
      dl_r0_gen_q       <= dl_newest_gen_q;
      dl_r0_gen_valid_q <= dl_have_gen_q;
    end else if (dl_lnk_re) begin
      dl_r0_data_q      <= {lnk_up_dl_data[HALF_W-1:0], dl_fr_low_q};
      dl_r0_tag_q       <= dl_fr_head_q[DLF_TAG_LSB+:NKR_TAG_W];
      dl_r0_last_q      <= dl_fr_head_q[DLF_SYM_LAST];
      dl_r0_gen_q       <= dl_fr_head_q[DLF_GEN_LSB+:NKR_GEN_W];
      dl_r0_gen_valid_q <= dl_fr_head_q[DLF_GEN_VALID];
    end
  end

  // ==========================================================================
  // Symbol binding
  // ==========================================================================
  // Each symbol binds one of two pin contexts. A context is bound again only
  // after the run stage has released it, so a symbol never drops the pins of
  // a symbol still in the queue.
  reg  [           1:0] dl_bind_state_q;
  reg                   dl_sym_open_q;
  reg  [ NKR_GEN_W-1:0] dl_sym_key_q;
  reg                   dl_sym_first_q;
  reg                   dl_sym_bound_q;
  reg                   dl_sym_ctx_q;
  reg  [ NKR_GEN_W-1:0] dl_sym_gen_q;
  reg                   dl_sym_gen_valid_q;
  reg  [NKR_SNAP_W-1:0] dl_sym_snap_q;
  reg                   dl_ctx_next_q;
  reg  [           1:0] dl_ctx_busy_q;

  wire                  dl_new_sym = !dl_sym_open_q || dl_r0_tag_q[NKR_GEN_W-1:0] != dl_sym_key_q;
  wire                  dl_sym_ready = dl_r0_valid_q && !dl_new_sym && dl_bind_state_q == BIND_IDLE;
  wire                  dl_bind_start = dl_r0_valid_q && dl_new_sym && dl_bind_state_q == BIND_IDLE;
  wire                  dl_ctx_free = !dl_ctx_busy_q[dl_ctx_next_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_bind_state_q    <= BIND_IDLE;
      dl_sym_open_q      <= 1'b0;
      dl_sym_key_q       <= {NKR_GEN_W{1'b0}};
      dl_sym_first_q     <= 1'b0;
      dl_sym_bound_q     <= 1'b0;
      dl_sym_ctx_q       <= 1'b0;
      dl_sym_gen_q       <= {NKR_GEN_W{1'b0}};
      dl_sym_gen_valid_q <= 1'b0;
      dl_sym_snap_q      <= {NKR_SNAP_W{1'b0}};
      dl_ctx_next_q      <= 1'b0;
      dl_ctx_busy_q      <= 2'b00;
      dl_pin_bind_valid  <= 1'b0;
      dl_pin_bind_ctx    <= 1'b0;
      dl_pin_bind_gen    <= {NKR_GEN_W{1'b0}};
    end else begin
      dl_pin_bind_valid <= 1'b0;
      if (dl_pin_release_valid) begin
        dl_ctx_busy_q[dl_pin_release_ctx] <= 1'b0;
      end
      if (dl_r0_move) begin
        dl_sym_first_q <= 1'b0;
      end
      if (dl_r0_move && dl_r0_last_q) begin
        dl_sym_open_q <= 1'b0;
      end

      case (dl_bind_state_q)
        BIND_IDLE: begin
          if (dl_bind_start && !dl_r0_gen_valid_q) begin
            dl_sym_open_q      <= 1'b1;
            dl_sym_key_q       <= dl_r0_tag_q[NKR_GEN_W-1:0];
            dl_sym_first_q     <= 1'b1;
            dl_sym_bound_q     <= 1'b0;
            dl_sym_gen_q       <= dl_r0_gen_q;
            dl_sym_gen_valid_q <= 1'b0;
          end else if (dl_bind_start) begin
            dl_bind_state_q <= BIND_ASK;
          end
        end
        BIND_ASK: begin
          if (dl_ctx_free) begin
            dl_pin_bind_valid <= 1'b1;
            dl_pin_bind_ctx   <= dl_ctx_next_q;
            dl_pin_bind_gen   <= dl_r0_gen_q;
            dl_bind_state_q   <= BIND_WAIT;
          end
        end
        default: begin
          if (wst_pin_bind_done) begin
            dl_bind_state_q              <= BIND_IDLE;
            dl_sym_open_q                <= 1'b1;
            dl_sym_key_q                 <= dl_r0_tag_q[NKR_GEN_W-1:0];
            dl_sym_first_q               <= 1'b1;
            dl_sym_bound_q               <= wst_pin_bind_ok;
            dl_sym_ctx_q                 <= dl_ctx_next_q;
            dl_sym_gen_q                 <= dl_r0_gen_q;
            dl_sym_gen_valid_q           <= 1'b1;
            dl_sym_snap_q                <= wst_pin_bind_snap;
            dl_ctx_next_q                <= dl_ctx_next_q ^ wst_pin_bind_ok;
            dl_ctx_busy_q[dl_ctx_next_q] <= wst_pin_bind_ok;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Broadcast to the children (root)
  // ==========================================================================
  reg  [           1:0] dl_dn_beat_q;
  reg                   dl_dn_busy_q;
  reg  [DLF_USED_W-1:0] dl_dn_head_q;
  reg  [NKR_BEAT_W-1:0] dl_dn_re_q;

  wire                  dl_dn_on = dl_root_q && dl_child_en_q != 2'b00;
  wire                  dl_dn_fire = dl_dn_valid && lnk_dn_dl_ready;
  wire                  dl_dn_end = dl_dn_fire && dl_dn_beat_q == 2'd2;

  assign dl_dn_valid = dl_dn_busy_q;
  assign dl_dn_last = dl_dn_beat_q == 2'd2;
  assign dl_dn_data = (dl_dn_beat_q == 2'd0) ? {{(NKR_TREE_W - DLF_USED_W) {1'b0}}, dl_dn_head_q}
      : (dl_dn_beat_q == 2'd1) ? dl_dn_re_q[HALF_W-1:0] : dl_dn_re_q[NKR_BEAT_W-1:HALF_W];

  // ==========================================================================
  // Bundle of the RE
  // ==========================================================================
  reg                     dl_b1_valid_q;
  reg  [  NKR_BEAT_W-1:0] dl_b1_data_q;
  reg  [   NKR_TAG_W-1:0] dl_b1_tag_q;
  reg                     dl_b1_first_q;
  reg                     dl_b1_last_q;
  reg                     dl_b1_bound_q;
  reg                     dl_b1_gen_valid_q;
  reg                     dl_b1_ctx_q;
  reg  [   NKR_GEN_W-1:0] dl_b1_gen_q;
  reg  [   NKR_PRB_W-1:0] dl_b1_prb_q;
  reg  [   NKR_PRB_W-1:0] dl_b1_first_prb_q;
  reg  [   NKR_PRB_W-1:0] dl_b1_count_q;
  reg  [             1:0] dl_b1_shift_q;
  reg  [NKR_BUNDLE_W-1:0] dl_b1_last_bundle_q;
  reg  [     NKR_K_W-1:0] dl_b1_layers_q;

  wire                    dl_b1_free = !dl_b1_valid_q || dl_rec_ready;
  wire [   SC_PROD_W-1:0] dl_r0_prod = dl_r0_tag_q[NKR_TAG_SC_LSB+:NKR_SC_W] * SC_DIV_MULT;
  wire [NKR_BUNDLE_W+1:0] dl_sym_layout = nkr_layout(dl_sym_snap_q);

  assign dl_r0_move = dl_sym_ready && dl_b1_free && (!dl_dn_on || !dl_dn_busy_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_b1_valid_q <= 1'b0;
      dl_dn_busy_q  <= 1'b0;
      dl_dn_beat_q  <= 2'd0;
    end else begin
      if (dl_r0_move) begin
        dl_b1_valid_q <= 1'b1;
      end else if (dl_rec_ready) begin
        dl_b1_valid_q <= 1'b0;
      end
      if (dl_r0_move && dl_dn_on) begin
        dl_dn_busy_q <= 1'b1;
      end else if (dl_dn_end) begin
        dl_dn_busy_q <= 1'b0;
      end
      if (dl_dn_fire) begin
        dl_dn_beat_q <= dl_dn_end ? 2'd0 : dl_dn_beat_q + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (dl_r0_move) begin
      dl_b1_data_q        <= dl_r0_data_q;
      dl_b1_tag_q         <= dl_r0_tag_q;
      dl_b1_first_q       <= dl_sym_first_q;
      dl_b1_last_q        <= dl_r0_last_q;
      dl_b1_bound_q       <= dl_sym_bound_q;
      dl_b1_gen_valid_q   <= dl_sym_gen_valid_q;
      dl_b1_ctx_q         <= dl_sym_ctx_q;
      dl_b1_gen_q         <= dl_sym_gen_q;
      dl_b1_prb_q         <= dl_r0_prod[SC_DIV_SHIFT+:NKR_PRB_W];
      dl_b1_first_prb_q   <= dl_sym_snap_q[NKR_SNAP_FIRST_LSB+:NKR_PRB_W];
      dl_b1_count_q       <= dl_sym_snap_q[NKR_SNAP_COUNT_LSB+:NKR_PRB_W];
      dl_b1_shift_q       <= dl_sym_layout[NKR_BUNDLE_W+:2];
      dl_b1_last_bundle_q <= dl_sym_layout[NKR_BUNDLE_W-1:0];
      dl_b1_layers_q      <= dl_sym_snap_q[NKR_SNAP_K_LSB+:NKR_K_W];
    end
    if (dl_r0_move && dl_dn_on) begin
      dl_dn_head_q <= {dl_r0_last_q, dl_sym_gen_valid_q, dl_sym_gen_q, dl_r0_tag_q};
      dl_dn_re_q   <= dl_r0_data_q;
    end
  end

  // A remainder shorter than P joins the last bundle
  wire [NKR_PRB_W-1:0] dl_b1_rel = dl_b1_prb_q - dl_b1_first_prb_q;
  wire dl_b1_range = dl_b1_prb_q >= dl_b1_first_prb_q && dl_b1_rel < dl_b1_count_q;
  wire [NKR_PRB_W-1:0] dl_b1_index = dl_b1_rel >> dl_b1_shift_q;
  wire dl_b1_past = dl_b1_index > {1'b0, dl_b1_last_bundle_q};
  reg [NKR_DL_FLAG_W-1:0] dl_b1_flags;

  always @(*) begin
    dl_b1_flags = FLAGS_NONE;
    dl_b1_flags[DL_FL_NO_WEIGHTS] = !dl_b1_gen_valid_q;
    dl_b1_flags[DL_FL_GEN_MISM]   = dl_b1_gen_valid_q && !dl_b1_bound_q;
    dl_b1_flags[DL_FL_FRAMING]    = dl_b1_bound_q && !dl_b1_range;
  end

  assign dl_rec_valid     = dl_b1_valid_q;
  assign dl_rec_data      = dl_b1_data_q;
  assign dl_rec_tag       = dl_b1_tag_q;
  assign dl_rec_flags     = dl_b1_flags;
  assign dl_rec_first     = dl_b1_first_q;
  assign dl_rec_last      = dl_b1_last_q;
  assign dl_rec_bound     = dl_b1_bound_q;
  assign dl_rec_ctx       = dl_b1_ctx_q;
  assign dl_rec_gen       = dl_b1_gen_q;
  assign dl_rec_bundle    = dl_b1_past ? dl_b1_last_bundle_q : dl_b1_index[NKR_BUNDLE_W-1:0];
  assign dl_rec_layers    = dl_b1_layers_q;
  assign dl_in_no_weights = dl_rec_valid && dl_rec_ready && !dl_b1_gen_valid_q;

  // The reserved TUSER bit, the pilot's subcarrier, the pilot's PRB shift
  // and the product bits below the PRB are not needed
  wire [NKR_SC_W+SC_DIV_SHIFT+2:0] unused_in = {
    dl_in_tuser[NKR_DL_IN_USER_W-1],
    ing_pil_tag[NKR_TAG_W-1:NKR_GEN_W],
    dl_pil_layout[NKR_BUNDLE_W+:2],
    dl_r0_prod[SC_DIV_SHIFT-1:0]
  };

endmodule

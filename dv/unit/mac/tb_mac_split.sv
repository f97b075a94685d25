// ============================================================================
// tb_mac_split.sv  One 128-antenna array against two 64-antenna arrays
// ============================================================================

module tb_mac_split
  import tb_mac_pkg::*;
#(
    parameter int LAYERS = 16
) (
    input  logic clk,
    output bit   split_done,
    output int   split_errors
);

  localparam int META_W = MT_LAYER_W * LAYERS + 32;
  localparam int FEEDS = 3;
  localparam int RES = 120;

  // Feed f: 0 is the 128-antenna array, 1 and 2 hold antennas 0-63 and 64-127
  localparam int ANTS[FEEDS] = '{128, 64, 64};
  localparam int BASES[FEEDS] = '{0, 0, 64};

  logic rst_n;

  // ==========================================================================
  // Arrays, load responders and feeds
  // ==========================================================================
  genvar f;
  generate
    for (f = 0; f < FEEDS; f++) begin : g_feed
      localparam int A = ANTS[f];
      localparam int NBW = (A > 16) ? $clog2(A / 16) : 1;
      localparam int QW = $clog2(A / 4);

      logic                       ing_dat_valid;
      logic                       mac_dat_ready;
      logic [              511:0] ing_dat_data;
      logic [            NBW-1:0] ing_dat_beat;
      logic                       ing_dat_last;
      logic [               30:0] ing_dat_tag;
      logic [                7:0] ing_dat_bundle;
      logic [               18:0] ing_dat_gen;
      logic [               15:0] ing_dat_flags;
      logic                       mac_re_valid;
      logic [      48*LAYERS-1:0] mac_re_part;
      logic [               30:0] mac_re_tag;
      logic [               18:0] mac_re_gen;
      logic [                7:0] mac_re_bundle;
      logic [               15:0] mac_re_flags;
      logic [               43:0] unused_snap;
      logic [         META_W-1:0] mac_re_meta;
      logic                       mac_wgen_ld_valid;
      logic                       wgen_mac_ld_ready;
      logic [               18:0] mac_wgen_ld_gen;
      logic [                7:0] mac_wgen_ld_bundle;
      logic                       mac_wgen_ld_set;
      logic                       wgen_mac_quad_valid;
      logic                       wgen_mac_quad_set;
      logic [             QW-1:0] wgen_mac_quad_idx;
      logic [4*LAYERS*WORD_W-1:0] wgen_mac_quad_data;
      logic                       wgen_mac_meta_valid;
      logic                       wgen_mac_meta_set;
      logic [         META_W-1:0] wgen_mac_meta_data;
      logic                       wgen_mac_ld_done;
      logic                       wgen_mac_ld_set;
      logic [                1:0] wgen_mac_ld_status;
      logic                       mac_wgen_row_ready;
      logic                       mac_wgen_col_valid;
      logic [  LAYERS*WORD_W-1:0] mac_wgen_col_data;
      logic [         LAYERS-1:0] mac_wgen_col_sat;
      logic                       mac_dl_ready;
      logic                       mac_dl_ld_ready;
      logic                       mac_dl_ld_set;
      logic                       mac_wgen_dl_valid;
      logic [               18:0] mac_wgen_dl_gen;
      logic [                7:0] mac_wgen_dl_bundle;
      logic                       mac_wgen_dl_set;
      logic                       mac_dl_ld_done;
      logic [                1:0] mac_dl_ld_status;
      logic                       mac_dl_lost;
      logic                       mac_dl_lost_set;
      logic                       mac_dl_valid;
      logic [            NBW-1:0] mac_dl_beat;
      logic [               47:0] mac_dl_user;
      logic [  2*SUM_W*LANES-1:0] mac_dl_sum;
      int                         loads_taken;
      logic                       loader_idle;

      nkr_mac #(
          .NKR_ANTENNAS(A),
          .NKR_LAYERS  (LAYERS)
      ) u_mac (
          .clk                (clk),
          .rst_n              (rst_n),
          .ing_dat_valid      (ing_dat_valid),
          .mac_dat_ready      (mac_dat_ready),
          .ing_dat_data       (ing_dat_data),
          .ing_dat_beat       (ing_dat_beat),
          .ing_dat_last       (ing_dat_last),
          .ing_dat_tag        (ing_dat_tag),
          .ing_dat_bundle     (ing_dat_bundle),
          .ing_dat_gen        (ing_dat_gen),
          .ing_dat_flags      (ing_dat_flags),
          .ing_dat_snap       (44'd0),
          .mac_re_valid       (mac_re_valid),
          .mac_re_part        (mac_re_part),
          .mac_re_tag         (mac_re_tag),
          .mac_re_gen         (mac_re_gen),
          .mac_re_bundle      (mac_re_bundle),
          .mac_re_flags       (mac_re_flags),
          .mac_re_snap        (unused_snap),
          .mac_re_meta        (mac_re_meta),
          .mac_wgen_ld_valid  (mac_wgen_ld_valid),
          .wgen_mac_ld_ready  (wgen_mac_ld_ready),
          .mac_wgen_ld_gen    (mac_wgen_ld_gen),
          .mac_wgen_ld_bundle (mac_wgen_ld_bundle),
          .mac_wgen_ld_set    (mac_wgen_ld_set),
          .wgen_mac_quad_valid(wgen_mac_quad_valid),
          .wgen_mac_quad_set  (wgen_mac_quad_set),
          .wgen_mac_quad_idx  (wgen_mac_quad_idx),
          .wgen_mac_quad_data (wgen_mac_quad_data),
          .wgen_mac_meta_valid(wgen_mac_meta_valid),
          .wgen_mac_meta_set  (wgen_mac_meta_set),
          .wgen_mac_meta_data (wgen_mac_meta_data),
          .wgen_mac_ld_done   (wgen_mac_ld_done),
          .wgen_mac_ld_set    (wgen_mac_ld_set),
          .wgen_mac_ld_status (wgen_mac_ld_status),
          .wgen_mac_mu_valid  (1'b0),
          .wgen_mac_mu_row    ('0),
          .wgen_mac_mu_data   ('0),
          .wgen_mac_mu_gsh    ('0),
          .wgen_mac_row_valid (1'b0),
          .mac_wgen_row_ready (mac_wgen_row_ready),
          .wgen_mac_row_data  ('0),
          .mac_wgen_col_valid (mac_wgen_col_valid),
          .mac_wgen_col_data  (mac_wgen_col_data),
          .mac_wgen_col_sat   (mac_wgen_col_sat),
          .dl_mac_ld_valid    (1'b0),
          .mac_dl_ld_ready    (mac_dl_ld_ready),
          .dl_mac_ld_gen      ('0),
          .dl_mac_ld_bundle   ('0),
          .mac_dl_ld_set      (mac_dl_ld_set),
          .mac_wgen_dl_valid  (mac_wgen_dl_valid),
          .wgen_mac_dl_ready  (1'b0),
          .mac_wgen_dl_gen    (mac_wgen_dl_gen),
          .mac_wgen_dl_bundle (mac_wgen_dl_bundle),
          .mac_wgen_dl_set    (mac_wgen_dl_set),
          .wgen_mac_dl_done   (1'b0),
          .wgen_mac_dl_set    (1'b0),
          .wgen_mac_dl_status ('0),
          .mac_dl_ld_done     (mac_dl_ld_done),
          .mac_dl_ld_status   (mac_dl_ld_status),
          .mac_dl_lost        (mac_dl_lost),
          .mac_dl_lost_set    (mac_dl_lost_set),
          .dl_mac_free        (1'b0),
          .dl_mac_free_set    (1'b0),
          .dl_mac_valid       (1'b0),
          .mac_dl_ready       (mac_dl_ready),
          .dl_mac_beat        ('0),
          .dl_mac_set         (1'b0),
          .dl_mac_zero        (1'b0),
          .dl_mac_sym         ('0),
          .dl_mac_user        ('0),
          .mac_dl_valid       (mac_dl_valid),
          .mac_dl_beat        (mac_dl_beat),
          .mac_dl_user        (mac_dl_user),
          .mac_dl_sum         (mac_dl_sum)
      );

      tb_mac_loader #(
          .ANTS  (A),
          .LAYERS(LAYERS),
          .BASE  (BASES[f])
      ) u_loader (
          .clk                (clk),
          .rst_n              (rst_n),
          .ready_percent      (100),
          .gap_percent        (10),
          .hold               (1'b0),
          .mac_wgen_ld_valid  (mac_wgen_ld_valid),
          .wgen_mac_ld_ready  (wgen_mac_ld_ready),
          .mac_wgen_ld_gen    (mac_wgen_ld_gen),
          .mac_wgen_ld_bundle (mac_wgen_ld_bundle),
          .mac_wgen_ld_set    (mac_wgen_ld_set),
          .wgen_mac_quad_valid(wgen_mac_quad_valid),
          .wgen_mac_quad_set  (wgen_mac_quad_set),
          .wgen_mac_quad_idx  (wgen_mac_quad_idx),
          .wgen_mac_quad_data (wgen_mac_quad_data),
          .wgen_mac_meta_valid(wgen_mac_meta_valid),
          .wgen_mac_meta_set  (wgen_mac_meta_set),
          .wgen_mac_meta_data (wgen_mac_meta_data),
          .wgen_mac_ld_done   (wgen_mac_ld_done),
          .wgen_mac_ld_set    (wgen_mac_ld_set),
          .wgen_mac_ld_status (wgen_mac_ld_status),
          .loads_taken        (loads_taken),
          .idle               (loader_idle)
      );

      tb_mac_feed #(
          .ANTS  (A),
          .LAYERS(LAYERS),
          .BASE  (BASES[f])
      ) u_feed (
          .clk           (clk),
          .rst_n         (rst_n),
          .ing_dat_valid (ing_dat_valid),
          .mac_dat_ready (mac_dat_ready),
          .ing_dat_data  (ing_dat_data),
          .ing_dat_beat  (ing_dat_beat),
          .ing_dat_last  (ing_dat_last),
          .ing_dat_tag   (ing_dat_tag),
          .ing_dat_bundle(ing_dat_bundle),
          .ing_dat_gen   (ing_dat_gen),
          .ing_dat_flags (ing_dat_flags),
          .mac_re_valid  (mac_re_valid),
          .mac_re_part   (mac_re_part),
          .mac_re_tag    (mac_re_tag),
          .mac_re_flags  (mac_re_flags)
      );
    end
  endgenerate

  // ==========================================================================
  // Sequence and comparison
  // ==========================================================================
  task automatic fault(string message);
    if (split_errors < 10) $display("ERROR split: %s", message);
    split_errors++;
  endtask

  re_c res[$];

  initial begin
    split_done   = 1'b0;
    split_errors = 0;
    rst_n        = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Bundles of 128 antennas, one of them invalid
    for (int b = 0; b < 6; b++) begin
      automatic bundle_c bb = new(5000, b, LAYERS, 128);
      bb.randomize_weights(14, 30);
      if (b == 4) bb.status = LD_INVALID;
      bundles[bundle_key(5000, b)] = bb;
    end
    for (int k = 0; k < RES; k++) begin
      automatic re_c r = new(128);
      r.gen    = 5000;
      r.bundle = k / 20;
      r.tag    = 31'(k);
      r.flags  = '0;
      r.randomize_samples();
      res.push_back(r);
      g_feed[0].u_feed.push(r);
      g_feed[1].u_feed.push(r);
      g_feed[2].u_feed.push(r);
    end
    while (g_feed[0].u_feed.parts.size() < RES || g_feed[1].u_feed.parts.size() < RES
           || g_feed[2].u_feed.parts.size() < RES) begin
      @(posedge clk);
    end

    for (int k = 0; k < RES; k++) begin
      automatic logic [48*LAYERS-1:0] whole = g_feed[0].u_feed.parts[k];
      automatic logic [48*LAYERS-1:0] low = g_feed[1].u_feed.parts[k];
      automatic logic [48*LAYERS-1:0] high = g_feed[2].u_feed.parts[k];
      automatic bundle_c b = bundles[bundle_key(5000, res[k].bundle)];
      automatic int pre[];
      automatic int pim[];
      model_detect(b, res[k], 0, 128, LAYERS, pre, pim);
      for (int l = 0; l < LAYERS; l++) begin
        automatic logic [23:0] sum_re = low[48*l+:24] + high[48*l+:24];
        automatic logic [23:0] sum_im = low[48*l+24+:24] + high[48*l+24+:24];
        automatic logic [23:0] exp_re = (b.status == LD_OK) ? pre[l][23:0] : 24'd0;
        automatic logic [23:0] exp_im = (b.status == LD_OK) ? pim[l][23:0] : 24'd0;
        if (whole[48*l+:48] !== {sum_im, sum_re})
          fault($sformatf(
                "RE %0d layer %0d: 128 antennas give %h, two 64-antenna arrays %h",
                k,
                l,
                whole[48*l+:48],
                {
                  sum_im, sum_re
                }
                ));
        if (whole[48*l+:48] !== {exp_im, exp_re})
          fault($sformatf(
                "RE %0d layer %0d: 128 antennas give %h, model %h",
                k,
                l,
                whole[48*l+:48],
                {
                  exp_im, exp_re
                }
                ));
      end
      if (g_feed[0].u_feed.flags[k] !== g_feed[1].u_feed.flags[k]
          || g_feed[0].u_feed.flags[k] !== g_feed[2].u_feed.flags[k])
        fault($sformatf("RE %0d flags differ between the arrays", k));
    end
    $display("split: %0d REs, 128-antenna sums against two 64-antenna sums, %0d mismatches", RES,
             split_errors);
    split_done = 1'b1;
  end

endmodule

// ============================================================================
// nkr_inv_d_chk.sv  Bounds on the inverter's own D
// ============================================================================

module nkr_inv_d_chk #(
    parameter int NKR_LAYERS = 16
) (
    input clk,
    input rst_n,

    // Gram beat stream
    input         gram_inv_valid,
    input         inv_gram_ready,
    input [255:0] gram_inv_data,
    input         gram_inv_last,

    // Inverse beat stream
    input         inv_wgen_valid,
    input         wgen_inv_ready,
    input [255:0] inv_wgen_data,
    input         inv_wgen_last,

    input [15:0] cfg_zf_thresh
);

  import "DPI-C" function int nkr_inv_d_open(
    input int    layers,
    input string path
  );
  import "DPI-C" function void nkr_inv_d_reset(input int id);
  import "DPI-C" function int nkr_inv_d_gram_beat(
    input int         id,
    input bit [255:0] beat,
    input int         last,
    input int         zf_thresh
  );
  import "DPI-C" function int nkr_inv_d_inv_beat(
    input int         id,
    input bit [255:0] beat,
    input int         last,
    input int         zf_thresh
  );
  import "DPI-C" function string nkr_inv_d_message(input int id);
  import "DPI-C" function int nkr_inv_d_count(
    input int id,
    input int which
  );
  import "DPI-C" function real nkr_inv_d_worst(
    input int id,
    input int which
  );

  int id;

  initial begin
    id = nkr_inv_d_open(NKR_LAYERS, $sformatf("%m"));
    if (id < 0) $error("no room for another inverse checker");
  end

  // Beats before the first reset come from the random power-up state
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // ZF threshold in force
  // A commit can change the threshold while a bundle is in flight, so the
  // larger of the present and the previous value is used. A larger
  // threshold only loosens the clamped-pivot term of the bound.
  logic [15:0] zf_prev;
  logic [15:0] zf_now;
  wire  [15:0] zf_bound = (zf_prev > zf_now) ? zf_prev : zf_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zf_prev <= cfg_zf_thresh;
      zf_now  <= cfg_zf_thresh;
    end else if (cfg_zf_thresh != zf_now) begin
      zf_prev <= zf_now;
      zf_now  <= cfg_zf_thresh;
    end
  end

  // Stream capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      if (id >= 0) nkr_inv_d_reset(id);
    end else if (reset_seen) begin
      if (gram_inv_valid && inv_gram_ready) begin
        if (nkr_inv_d_gram_beat(id, gram_inv_data, int'(gram_inv_last), int'(zf_bound)) != 0)
          $error("%s", nkr_inv_d_message(id));
      end
      if (inv_wgen_valid && wgen_inv_ready) begin
        if (nkr_inv_d_inv_beat(id, inv_wgen_data, int'(inv_wgen_last), int'(zf_bound)) != 0)
          $error("%s", nkr_inv_d_message(id));
      end
    end
  end

  // End of test figures
  final begin
    if (id >= 0) begin
      if (nkr_inv_d_count(id, 0) > 0)
        $display(
            "%m: %0d bundles inverted, %0d checked, %0d exempt (WEIGHT_SAT), %0d without D, worst Hermitian %.3f, worst residual %.3f",
            nkr_inv_d_count(id, 0), nkr_inv_d_count(id, 1), nkr_inv_d_count(id, 2),
            nkr_inv_d_count(id, 3), nkr_inv_d_worst(id, 0), nkr_inv_d_worst(id, 1));
      if (nkr_inv_d_count(id, 0) > 0 && nkr_inv_d_count(id, 1) == 0)
        $error("%0d bundles inverted and none checked", nkr_inv_d_count(id, 0));
    end
  end

endmodule

bind nkr_inv nkr_inv_d_chk #(
    .NKR_LAYERS(NKR_LAYERS)
) u_nkr_inv_d_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .gram_inv_valid(gram_inv_valid),
    .inv_gram_ready(inv_gram_ready),
    .gram_inv_data (gram_inv_data),
    .gram_inv_last (gram_inv_last),
    .inv_wgen_valid(inv_wgen_valid),
    .wgen_inv_ready(wgen_inv_ready),
    .inv_wgen_data (inv_wgen_data),
    .inv_wgen_last (inv_wgen_last),
    .cfg_zf_thresh (cfg_zf_thresh)
);

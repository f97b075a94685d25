// ============================================================================
// nkr_reset_sync.v  Reset synchronizer, asynchronous assertion
// ============================================================================

module nkr_reset_sync (
    input  clk,
    input  rst_n_in,
    output rst_n_out
);

  nkr_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n_in),
      .d    (1'b1),
      .q    (rst_n_out)
  );

endmodule

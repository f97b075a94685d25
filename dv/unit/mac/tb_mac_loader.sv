// ============================================================================
// tb_mac_loader.sv  Weight-load responder standing in for wgen
// ============================================================================

// The current bundle is a class handle set with a blocking assignment in
// the clocked process, which is safe because only this process reads it.
/* verilator lint_off BLKSEQ */

module tb_mac_loader
  import tb_mac_pkg::*;
#(
    parameter int ANTS   = 64,
    parameter int LAYERS = 16,
    parameter int BASE   = 0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  int                              ready_percent,
    input  int                              gap_percent,
    input  logic                            hold,
    input  logic                            mac_wgen_ld_valid,
    output logic                            wgen_mac_ld_ready,
    input  logic [                    18:0] mac_wgen_ld_gen,
    input  logic [                     7:0] mac_wgen_ld_bundle,
    input  logic                            mac_wgen_ld_set,
    output logic                            wgen_mac_quad_valid,
    output logic                            wgen_mac_quad_set,
    output logic [      $clog2(ANTS/4)-1:0] wgen_mac_quad_idx,
    output logic [     4*LAYERS*WORD_W-1:0] wgen_mac_quad_data,
    output logic                            wgen_mac_meta_valid,
    output logic                            wgen_mac_meta_set,
    output logic [MT_LAYER_W*LAYERS+32-1:0] wgen_mac_meta_data,
    output logic                            wgen_mac_ld_done,
    output logic                            wgen_mac_ld_set,
    output logic [                     1:0] wgen_mac_ld_status,
    output int                              loads_taken,
    output logic                            idle
);

  localparam int QUADS = ANTS / 4;

  typedef enum int {
    L_IDLE,
    L_WAIT,
    L_META,
    L_QUADS,
    L_DONE
  } load_state_e;

  load_state_e state;
  bundle_c     cur;
  logic        cur_set;
  int          count;
  int          quad;

  assign idle = state == L_IDLE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state               <= L_IDLE;
      wgen_mac_ld_ready   <= 1'b0;
      wgen_mac_quad_valid <= 1'b0;
      wgen_mac_meta_valid <= 1'b0;
      wgen_mac_ld_done    <= 1'b0;
      loads_taken         <= 0;
    end else begin
      wgen_mac_quad_valid <= 1'b0;
      wgen_mac_meta_valid <= 1'b0;
      wgen_mac_ld_done    <= 1'b0;
      case (state)
        L_IDLE: begin
          if (mac_wgen_ld_valid && wgen_mac_ld_ready) begin
            automatic int key = bundle_key(int'(mac_wgen_ld_gen), int'(mac_wgen_ld_bundle));
            if (!bundles.exists(key)) begin
              $display("FAIL tb_mac: load of unknown bundle gen %0d bundle %0d", mac_wgen_ld_gen,
                       mac_wgen_ld_bundle);
              $finish;
            end
            cur = bundles[key];
            cur.loads++;
            cur_set           <= mac_wgen_ld_set;
            count             <= 2 + cur.delay;
            loads_taken       <= loads_taken + 1;
            wgen_mac_ld_ready <= 1'b0;
            state             <= L_WAIT;
          end else begin
            wgen_mac_ld_ready <= rng_chance(ready_percent);
          end
        end
        L_WAIT: begin
          if (count == 0) begin
            state <= L_META;
          end else begin
            count <= count - 1;
          end
        end
        L_META: begin
          wgen_mac_meta_valid <= 1'b1;
          wgen_mac_meta_set   <= cur_set;
          wgen_mac_meta_data  <= cur.meta[MT_LAYER_W*LAYERS+32-1:0];
          quad                <= 0;
          state               <= cur.status == LD_OK ? L_QUADS : L_DONE;
        end
        L_QUADS: begin
          if (!hold && !rng_chance(gap_percent)) begin
            automatic logic [4*MAX_LAYERS*WORD_W-1:0] data = cur.quad(quad, BASE);
            wgen_mac_quad_valid <= 1'b1;
            wgen_mac_quad_set   <= cur_set;
            wgen_mac_quad_idx   <= quad[$clog2(ANTS/4)-1:0];
            wgen_mac_quad_data  <= data[4*LAYERS*WORD_W-1:0];
            quad                <= quad + 1;
            if (quad == QUADS - 1) state <= L_DONE;
          end
        end
        default: begin
          wgen_mac_ld_done   <= 1'b1;
          wgen_mac_ld_set    <= cur_set;
          wgen_mac_ld_status <= cur.status[1:0];
          state              <= L_IDLE;
        end
      endcase
    end
  end

endmodule

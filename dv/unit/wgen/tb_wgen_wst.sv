// ============================================================================
// tb_wgen_wst.sv  Behavioural weight store for the wgen test
// ============================================================================

// Responses are computed in the clocked process with blocking temporaries
/* verilator lint_off BLKSEQ */

module tb_wgen_wst
  import tb_mac_pkg::*;
  import tb_wgen_pkg::*;
#(
    parameter int ANTS   = 64,
    parameter int LAYERS = 16,
    parameter int SLOT_W = 8,
    parameter int QW     = 4
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  int                                busy_percent,
    input  logic                              wgen_find_valid,
    input  logic   [                    18:0] wgen_find_gen,
    input  logic   [                     7:0] wgen_find_bundle,
    output logic                              wst_find_done,
    output logic                              wst_find_ok,
    output logic   [              SLOT_W-1:0] wst_find_slot,
    input  logic                              wgen_rd_req,
    input  logic   [              SLOT_W-1:0] wgen_rd_slot,
    input  logic   [                  QW-1:0] wgen_rd_quad,
    output logic                              wst_wgen_rd_gnt,
    output logic                              wst_wgen_rd_valid,
    output logic   [     4*LAYERS*WORD_W-1:0] wst_rd_data,
    input  logic                              wgen_wr_req,
    input  logic   [              SLOT_W-1:0] wgen_wr_slot,
    input  logic   [                  QW-1:0] wgen_wr_quad,
    input  logic   [     4*LAYERS*WORD_W-1:0] wgen_wr_data,
    output logic                              wst_wgen_wr_gnt,
    input  logic                              wgen_meta_valid,
    input  logic   [              SLOT_W-1:0] wgen_meta_slot,
    input  logic   [MT_LAYER_W*LAYERS+32-1:0] wgen_meta_data,
    input  logic                              wgen_meta_state_valid,
    input  logic                              ld0_req,
    input  logic   [                    18:0] ld0_gen,
    input  logic   [                     7:0] ld0_bundle,
    output logic                              wst_ld0_done,
    output logic   [                     1:0] wst_ld0_status,
    output logic   [              SLOT_W-1:0] wst_ld0_slot,
    output logic   [MT_LAYER_W*LAYERS+32-1:0] wst_ld0_meta,
    input  logic                              ld0_rd_req,
    input  logic   [              SLOT_W-1:0] ld0_rd_slot,
    input  logic   [                  QW-1:0] ld0_rd_quad,
    output logic                              wst_ld0_rd_gnt,
    output logic                              wst_ld0_rd_valid,
    input  logic                              ld0_retire,
    input  logic   [              SLOT_W-1:0] ld0_retire_slot,
    input  longint                            cyc
);

  localparam int META_W = MT_LAYER_W * LAYERS + 32;

  // Read by the test at the end, never reset
  int protocol_errors;
  int meta_events;

  initial begin
    protocol_errors = 0;
    meta_events     = 0;
  end

  task automatic fault(string message);
    if (protocol_errors < 10) $display("ERROR wst at cycle %0d: %s", cyc, message);
    protocol_errors++;
  endtask

  // ==========================================================================
  // One array access a cycle: the load port first, then writes, then reads.
  // A busy cycle stands for a che write.
  // ==========================================================================
  logic avail_q;

  always_comb begin
    wst_ld0_rd_gnt  = avail_q && ld0_rd_req;
    wst_wgen_wr_gnt = avail_q && !ld0_rd_req && wgen_wr_req;
    wst_wgen_rd_gnt = avail_q && !ld0_rd_req && !wgen_wr_req && wgen_rd_req;
  end

  // Answers two cycles later, read data NKR_WST_RD_LAT = 2 cycles after grant
  logic                       find_p1_valid;
  logic                       find_p1_ok;
  logic [         SLOT_W-1:0] find_p1_slot;
  logic                       ld_p1_valid;
  logic [                1:0] ld_p1_status;
  logic [         SLOT_W-1:0] ld_p1_slot;
  logic [         META_W-1:0] ld_p1_meta;
  logic                       rd_p1_wgen;
  logic                       rd_p1_ld;
  logic [4*LAYERS*WORD_W-1:0] rd_p1_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q           <= 1'b0;
      find_p1_valid     <= 1'b0;
      ld_p1_valid       <= 1'b0;
      rd_p1_wgen        <= 1'b0;
      rd_p1_ld          <= 1'b0;
      wst_find_done     <= 1'b0;
      wst_ld0_done      <= 1'b0;
      wst_wgen_rd_valid <= 1'b0;
      wst_ld0_rd_valid  <= 1'b0;
    end else begin
      avail_q <= !rng_chance(busy_percent);

      // Find
      find_p1_valid <= wgen_find_valid;
      if (wgen_find_valid) begin
        automatic int key = bundle_key(int'(wgen_find_gen), int'(wgen_find_bundle));
        find_p1_ok   <= slot_of.exists(key);
        find_p1_slot <= slot_of.exists(key) ? SLOT_W'(slot_of[key]) : '0;
      end
      wst_find_done <= find_p1_valid;
      wst_find_ok   <= find_p1_ok;
      wst_find_slot <= find_p1_slot;

      // Load requests
      ld_p1_valid   <= ld0_req;
      if (ld0_req) begin
        automatic int key = bundle_key(int'(ld0_gen), int'(ld0_bundle));
        ld_p1_slot <= '0;
        ld_p1_meta <= '0;
        if (!slot_of.exists(key)) begin
          ld_p1_status <= 2'(LD_MISMATCH);
        end else begin
          automatic slot_c s = slots[slot_of[key]];
          ld_p1_slot <= SLOT_W'(slot_of[key]);
          case (s.state)
            ST_VALID: begin
              ld_p1_status <= 2'(LD_OK);
              ld_p1_meta   <= s.meta[META_W-1:0];
              s.readers++;
            end
            ST_INVALID: ld_p1_status <= 2'(LD_INVALID);
            default:    ld_p1_status <= 2'(LD_WAIT);
          endcase
        end
      end
      wst_ld0_done   <= ld_p1_valid;
      wst_ld0_status <= ld_p1_status;
      wst_ld0_slot   <= ld_p1_slot;
      wst_ld0_meta   <= ld_p1_meta;

      if (ld0_retire) begin
        if (!slots.exists(int'(ld0_retire_slot)) || slots[int'(ld0_retire_slot)].readers == 0)
          fault($sformatf("retire of slot %0d without a reader", ld0_retire_slot));
        else slots[int'(ld0_retire_slot)].readers--;
      end

      // Reads
      rd_p1_wgen <= wst_wgen_rd_gnt;
      rd_p1_ld   <= wst_ld0_rd_gnt;
      if (wst_wgen_rd_gnt) begin
        if (!slots.exists(int'(wgen_rd_slot))) begin
          fault($sformatf("wgen read of empty slot %0d", wgen_rd_slot));
        end else begin
          automatic
          logic [4*MAX_LAYERS*WORD_W-1:0]
          q = slots[int'(wgen_rd_slot)].quad(
              int'(wgen_rd_quad)
          );
          if (slots[int'(wgen_rd_slot)].state != ST_ESTIMATED)
            fault($sformatf("wgen read of slot %0d after its weights", wgen_rd_slot));
          slots[int'(wgen_rd_slot)].reads++;
          rd_p1_data <= q[4*LAYERS*WORD_W-1:0];
        end
      end
      if (wst_ld0_rd_gnt) begin
        if (!slots.exists(int'(ld0_rd_slot))) begin
          fault($sformatf("load read of empty slot %0d", ld0_rd_slot));
        end else begin
          automatic
          logic [4*MAX_LAYERS*WORD_W-1:0]
          q = slots[int'(ld0_rd_slot)].quad(
              int'(ld0_rd_quad)
          );
          if (slots[int'(ld0_rd_slot)].readers == 0)
            fault($sformatf("load read of slot %0d without a registered reader", ld0_rd_slot));
          rd_p1_data <= q[4*LAYERS*WORD_W-1:0];
        end
      end
      wst_wgen_rd_valid <= rd_p1_wgen;
      wst_ld0_rd_valid  <= rd_p1_ld;
      wst_rd_data       <= rd_p1_data;

      // Weight writes, in place of the estimates
      if (wst_wgen_wr_gnt) begin
        if (!slots.exists(int'(wgen_wr_slot))) begin
          fault($sformatf("write of empty slot %0d", wgen_wr_slot));
        end else begin
          automatic slot_c s = slots[int'(wgen_wr_slot)];
          automatic logic [4*MAX_LAYERS*WORD_W-1:0] d = '0;
          if (s.state != ST_ESTIMATED) fault($sformatf("write of finished slot %0d", wgen_wr_slot));
          if (int'(wgen_wr_quad) != s.writes)
            fault($sformatf("slot %0d quad %0d written out of order", wgen_wr_slot, wgen_wr_quad));
          if (s.reads <= int'(wgen_wr_quad))
            fault($sformatf(
                  "slot %0d quad %0d written before it was read", wgen_wr_slot, wgen_wr_quad));
          d[4*LAYERS*WORD_W-1:0] = wgen_wr_data;
          s.write_quad(int'(wgen_wr_quad), d);
          s.writes++;
        end
      end

      // Metadata completes the bundle
      if (wgen_meta_valid) begin
        if (!slots.exists(int'(wgen_meta_slot))) begin
          fault($sformatf("metadata for empty slot %0d", wgen_meta_slot));
        end else begin
          automatic slot_c s = slots[int'(wgen_meta_slot)];
          if (s.state != ST_ESTIMATED)
            fault($sformatf("second metadata for slot %0d", wgen_meta_slot));
          if (wgen_meta_state_valid && s.writes != ANTS / 4)
            fault($sformatf("slot %0d valid after %0d quads", wgen_meta_slot, s.writes));
          s.meta             = '0;
          s.meta[META_W-1:0] = wgen_meta_data;
          s.state            = wgen_meta_state_valid ? ST_VALID : ST_INVALID;
          s.meta_writes++;
          s.meta_cycle = cyc;
          meta_events++;
        end
      end
    end
  end

endmodule

// ============================================================================
// tb_mac_feed.sv  Data RE source and result collector for one array
// ============================================================================

// Agent state lives in blocking variables of the clocked process
/* verilator lint_off BLKSEQ */

module tb_mac_feed
  import tb_mac_pkg::*;
#(
    parameter int ANTS   = 64,
    parameter int LAYERS = 16,
    parameter int BASE   = 0
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    output logic                                       ing_dat_valid,
    input  logic                                       mac_dat_ready,
    output logic [                              511:0] ing_dat_data,
    output logic [((ANTS>16)?$clog2(ANTS/16) : 1)-1:0] ing_dat_beat,
    output logic                                       ing_dat_last,
    output logic [                               30:0] ing_dat_tag,
    output logic [                                7:0] ing_dat_bundle,
    output logic [                               18:0] ing_dat_gen,
    output logic [                               15:0] ing_dat_flags,
    input  logic                                       mac_re_valid,
    input  logic [                      48*LAYERS-1:0] mac_re_part,
    input  logic [                               30:0] mac_re_tag,
    input  logic [                               15:0] mac_re_flags
);

  localparam int NB = ANTS / 16;

  re_c                    send_q [$];
  re_c                    cur;
  int                     beat;
  bit                     active;
  longint                 stalls;

  logic   [48*LAYERS-1:0] parts  [$];
  logic   [         30:0] tags   [$];
  logic   [         15:0] flags  [$];

  function automatic void push(re_c r);
    send_q.push_back(r);
  endfunction

  function automatic int pending();
    return send_q.size() + (active ? 1 : 0);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active = 1'b0;
      beat   = 0;
      stalls = 0;
      ing_dat_valid <= 1'b0;
    end else begin
      if (ing_dat_valid && !mac_dat_ready) stalls++;
      if (ing_dat_valid && mac_dat_ready) begin
        if (beat == NB - 1) active = 1'b0;
        else beat++;
      end
      if (!active && send_q.size() != 0) begin
        cur    = send_q.pop_front();
        active = 1'b1;
        beat   = 0;
      end
      ing_dat_valid <= active;
      if (active) begin
        ing_dat_data   <= cur.beat_data(beat, BASE);
        ing_dat_beat   <= beat[$bits(ing_dat_beat)-1:0];
        ing_dat_last   <= beat == NB - 1;
        ing_dat_tag    <= cur.tag;
        ing_dat_gen    <= cur.gen[18:0];
        ing_dat_bundle <= cur.bundle[7:0];
        ing_dat_flags  <= cur.flags;
      end
    end
  end

  always @(posedge clk) begin
    if (mac_re_valid) begin
      parts.push_back(mac_re_part);
      tags.push_back(mac_re_tag);
      flags.push_back(mac_re_flags);
    end
  end

endmodule

// ============================================================================
// tb_wgen_pkg.sv  Weight-store slots shared by the stand-in and the test
// ============================================================================

package tb_wgen_pkg;

  import tb_mac_pkg::*;

  localparam int ST_ESTIMATED = 1;
  localparam int ST_VALID = 2;
  localparam int ST_INVALID = 3;

  class slot_c;
    int gen;
    int bundle;
    int state;
    int ants;
    int layers;
    int row_re[][];
    int row_im[][];
    logic [META_MAX_W-1:0] meta;
    int readers;
    int writes;
    int reads;
    int meta_writes;
    longint meta_cycle;

    function new(int gen_in, int bundle_in, int ants_in, int layers_in);
      gen         = gen_in;
      bundle      = bundle_in;
      ants        = ants_in;
      layers      = layers_in;
      state       = ST_ESTIMATED;
      readers     = 0;
      writes      = 0;
      reads       = 0;
      meta_writes = 0;
      meta        = '0;
      row_re      = new[ants];
      row_im      = new[ants];
      foreach (row_re[a]) begin
        row_re[a] = new[layers];
        row_im[a] = new[layers];
      end
    endfunction

    // Rows 4q to 4q+3, row r at [r*layers*36], word l at [36l]
    function logic [4*MAX_LAYERS*WORD_W-1:0] quad(int q);
      logic [4*MAX_LAYERS*WORD_W-1:0] data = '0;
      for (int r = 0; r < 4; r++) begin
        for (int l = 0; l < layers; l++) begin
          data[(r*layers+l)*WORD_W+:WORD_W] = word(row_re[4*q+r][l], row_im[4*q+r][l]);
        end
      end
      return data;
    endfunction

    function void write_quad(int q, logic [4*MAX_LAYERS*WORD_W-1:0] data);
      for (int r = 0; r < 4; r++) begin
        for (int l = 0; l < layers; l++) begin
          row_re[4*q+r][l] = sext(longint'(data[(r*layers+l)*WORD_W+:EST_W]), EST_W);
          row_im[4*q+r][l] = sext(longint'(data[(r*layers+l)*WORD_W+EST_W+:EST_W]), EST_W);
        end
      end
    endfunction
  endclass

  slot_c slots[int];
  int slot_of[int];

  function automatic void store_clear();
    slots.delete();
    slot_of.delete();
  endfunction

endpackage

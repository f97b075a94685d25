// ============================================================================
// tree_order.svh  Antenna blocks assigned to the chips in other orders
// ============================================================================
// builds: a16_l4_c2 a16_l4_c4
// seeds: 1 2
// accept: a16_l4_c4/1 a16_l4_c4/2 a16_l4_c2/2

`include "nkr_tb_tree.svh"

// Each pair of slots runs with its own assignment of antenna blocks to
// chips, while the model keeps the array order, so every order must give
// the model's bits.
task automatic test_tree_order();
  int classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0,
                      0, 0};
  int orders2[2][2] = '{'{1, 0}, '{0, 1}};
  int orders4[4][4] = '{'{3, 2, 1, 0}, '{2, 0, 3, 1}, '{1, 3, 0, 2}, '{0, 1, 2, 3}};
  int first = 0;

  tree_start("tree_order", 2_000_000);
  tree_link_up();
  tree_short_setup(8);
  first = (CHIPS == 4) ? 2 * ((env.seed - 1) % 2) : 0;

  for (int i = 0; i < 4; i++) begin
    string order = "";
    for (int c = 0; c < CHIPS; c++) begin
      tree_block[c] = (CHIPS == 4) ? orders4[first + i / 2][c] : orders2[i / 2][c];
      order = {order, $sformatf(" %0d", tree_block[c])};
    end
    env.note($sformatf("chip blocks%s", order));
    tree_short_channel(i);
    env.clear_phase();
    tree_run_next_slot(classes, 2, 5);
    env.drain();
    env.check_accuracy($sformatf("slot %0d", i));
  end

  tree_check_chips(0);
  tree_finish(1'b0);
endtask

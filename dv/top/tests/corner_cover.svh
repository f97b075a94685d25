// ============================================================================
// corner_cover.svh  Corner cases of the requirements at 16 antennas
// ============================================================================
// builds: a16_l4_c1
// seeds: 1

task automatic test_corner_cover();
  int        pilot_data [14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        pilot_data2[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        pilot_last [14] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, CLASS_PILOT};
  int        data_first [14] = '{CLASS_DATA, CLASS_DATA, CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        lo = 40 * 12;
  int        edge_first = 268 * 12;
  bit [31:0] table_entry[8];
  longint    sym_start;

  env = new("corner_cover", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 3_000_000;
  env.start();
  corners_base();
  env.load_pilots(0, 4 * 12);
  env.load_pilots(lo, lo + 8 * 12);
  env.load_pilots(edge_first, 273 * 12);

  // Odd final bundle at the carrier edge, one all-zero and four saturated antennas
  corners_base();
  env.sc.prb_first = 268;
  env.sc.prb_count = 5;
  env.sc.zero_ant  = 5;
  env.sc.sat_ant   = 8;
  env.sc.sat_count = 4;
  env.sc.data_sat  = 1;
  env.note("final bundle of 3 PRBs at PRB 270, antenna 5 silent, antennas 8 to 11 saturated");
  env.configure(env.pos_sfn, env.pos_slot);
  env.set_schedule(env.pos_slot, pilot_data);
  for (int i = 0; i < 8; i++) env.apb.rd(REG_PILOT_BASE + 16'(4 * (edge_first + i)), table_entry[i]);

  // Pilot table reads across the pilot burst
  fork
    env.run_slot(env.pos_sfn, env.pos_slot, 0, 1);
    begin
      bit [31:0] v;
      for (int n = 0; n < 48; n++) begin
        env.apb.rd(REG_PILOT_BASE + 16'(4 * (edge_first + n % 8)), v);
        if (v != table_entry[n%8]) begin
          env.fail($sformatf("pilot entry %0d reads 0x%08x in traffic", edge_first + n % 8, v));
        end
      end
    end
  join
  env.advance_slot();
  env.drain();
  corners_check_flag("edge", FL_IN_SAT, 1'b1);
  corners_check_sat(0, NKR_ANTENNAS);

  // Pilot at the end of a slot, then the next slot's data before its own pilot
  corners_base();
  env.note("pilot on symbol 13, then data on symbols 0 and 1 of the next slot");
  env.run_next_slot(pilot_last, 13, 13);
  env.sb.flags_seen = '0;
  env.configure(env.pos_sfn, env.pos_slot, 1'b0);
  env.set_schedule(env.pos_slot, data_first);
  env.run_slot(env.pos_sfn, env.pos_slot, 0, 1);
  env.drain();
  corners_check_flag("data before the slot's pilot", FL_NO_WEIGHTS, 1'b1);
  env.sb.flags_seen = '0;
  env.run_slot(env.pos_sfn, env.pos_slot, 2, 3);
  env.advance_slot();
  env.drain();
  corners_check_flag("data after the slot's pilot", FL_NO_WEIGHTS, 1'b0);

  // Framing errors in a data symbol, then a clean data symbol
  corners_base();
  env.sb.flags_seen = '0;
  env.configure(env.pos_sfn, env.pos_slot);
  env.set_schedule(env.pos_slot, pilot_data2);
  env.note("framing errors in data");
  env.run_slot(env.pos_sfn, env.pos_slot, 0, 0);
  sym_start = u_harness.vchip[0].cycle;
  corners_framing_symbol(env.pos_sfn, env.pos_slot, 1);
  while (u_harness.vchip[0].cycle - sym_start < longint'(SYMBOL_PERIOD)) @(posedge u_harness.clk);
  env.run_slot(env.pos_sfn, env.pos_slot, 2, 2);
  env.advance_slot();
  env.drain();
  corners_check_flag("framing", FL_FRAMING, 1'b1);
  corners_check_flag("framing", FL_RANGE, 1'b1);

  // Short, long and swapped REs in a pilot symbol close bundles 0 to 2 invalid
  corners_base();
  env.sc.k         = NKR_LAYERS;
  env.sc.prb_first = 40;
  env.sc.prb_count = 8;
  env.sb.flags_seen = '0;
  env.configure(env.pos_sfn, env.pos_slot);
  env.set_schedule(env.pos_slot, pilot_data);
  env.note("framing errors in a pilot");
  bad_input_pilot(env.pos_sfn, env.pos_slot, 0, lo);
  bad_input_data(env.pos_sfn, env.pos_slot, 1, lo);
  env.advance_slot();
  env.drain();
  corners_check_flag("pilot framing", FL_INVALID, 1'b1);
  corners_check_flag("data order", FL_FRAMING, 1'b1);

  // Pilot over PRBs whose table entries were never written
  corners_base();
  env.sc.prb_first = 100;
  env.sb.flags_seen = '0;
  env.note("pilot over unwritten table entries");
  env.run_next_slot(pilot_data, 0, 1);
  env.drain();
  corners_check_flag("pilot unset", FL_INVALID, 1'b1);

  env.check_stream_counters();
  env.check_counter(CNT_FRAMING, "FRAMING");
  env.check_err((1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) | (1 << ERR_BUNDLE_TO) |
                (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF));

  // Interrupt on FRAMING, then an unlisted address
  env.apb.wr(REG_IRQ_EN, 32'(1 << ERR_FRAMING));
  repeat (20) @(posedge u_harness.clk);
  if (u_harness.vchip[0].irq !== 1'b1) env.fail("irq low with FRAMING enabled and set");
  env.apb.wr(REG_ERR, 32'(1 << ERR_FRAMING));
  repeat (20) @(posedge u_harness.clk);
  if (u_harness.vchip[0].irq !== 1'b0) env.fail("irq high after FRAMING was cleared");
  env.apb.wr(REG_IRQ_EN, 32'h0);
  regs_expect_slverr(16'h0060);
  env.finish(0);
endtask

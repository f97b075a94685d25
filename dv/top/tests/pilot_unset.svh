// ============================================================================
// pilot_unset.svh  Pilot table after a core reset, unwritten entries
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2 3
// accept: a64_l16_c1/2 a64_l16_c1/3

// Bundles 0, 2 and 3 of the four get their pilot entries; bundle 1 keeps
// one entry unwritten, so it must come out INVALID with PILOT_UNSET
task automatic pilot_unset_load();
  env.load_pilots(0, 30);
  env.load_pilots(31, 96);
endtask

task automatic pilot_unset_slot(string what);
  int        classes[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  bit [31:0] v;
  env.sc.k         = 4;
  env.sc.prb_count = 8;
  env.clear_phase();
  env.run_next_slot(classes, 0, 1);
  env.drain();
  if (!env.sb.flags_seen[FL_INVALID]) env.fail($sformatf("%s: no RE flagged INVALID", what));
  env.apb.rd(REG_ERR, v);
  if (!v[ERR_PILOT_UNSET]) env.fail($sformatf("%s: ERR 0x%06x lacks PILOT_UNSET", what, v));
  env.check_counter(CNT_BUNDLE_OK, "BUNDLE_OK");
  env.check_counter(CNT_BUNDLE_BAD, "BUNDLE_BAD");
  env.apb.wr(REG_ERR, 32'hFFFF_FFFF);
endtask

task automatic test_pilot_unset();
  bit [31:0] v;
  bit        err;

  env = new("pilot_unset", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 600_000;
  env.start();

  // Entries read zero before the first write
  env.apb.rd(REG_PILOT_BASE + 16'(4 * 30), v);
  if (v != 0) env.fail($sformatf("PILOT 30 reads 0x%08x before any write", v));
  pilot_unset_load();
  pilot_unset_slot("after power-up");

  // Core reset: every entry reads zero again. The first APB transfer after
  // the release writes the table and must meet the transfer time bound.
  env.core_reset(30);
  env.wait_core_ready();
  env.drv.aborted = 1'b0;
  env.apb.write(REG_PILOT_BASE + 16'(4 * 5), 32'h4000_0000, err);
  if (err) env.fail("first pilot table write after the core reset got PSLVERR");
  env.apb.rd(REG_PILOT_BASE + 16'(4 * 5), v);
  if (v != 32'h4000_0000) env.fail($sformatf("PILOT 5 reads 0x%08x after its write", v));
  env.apb.rd(REG_PILOT_BASE + 16'(4 * 40), v);
  if (v != 0) env.fail($sformatf("PILOT 40 reads 0x%08x after the core reset", v));
  pilot_unset_load();
  pilot_unset_slot("after the core reset");

  // Every entry written, every bundle valid
  env.load_pilots(30, 31);
  env.clear_phase();
  begin
    int classes[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    env.run_next_slot(classes, 0, 1);
  end
  env.drain();
  if (env.sb.flags_seen[FL_INVALID]) env.fail("INVALID with every pilot entry written");
  env.check_stream_counters();
  env.finish(0);
endtask

// ============================================================================
// commit_overlap.svh  COMMIT write meeting the first beat of its slot
// ============================================================================
// builds: a16_l4_c1
// seeds: 1 2 3
// accept: a16_l4_c1/2 a16_l4_c1/3

// Bus times of one APB write and of the next uplink beat
class overlap_watch;
  virtual nkr_chip_if vif;
  bit [15:0] addr;
  bit       setup_seen = 0;
  bit       end_seen = 0;
  bit       beat_seen = 0;
  realtime  setup_time;
  realtime  end_time;
  realtime  beat_time;

  function new(virtual nkr_chip_if chip, bit [15:0] write_addr);
    vif  = chip;
    addr = write_addr;
  endfunction

  task apb_side();
    while (!end_seen) begin
      @(posedge vif.pclk);
      if (vif.psel === 1'b1 && vif.pwrite === 1'b1 && vif.paddr === addr) begin
        if (vif.penable === 1'b0 && !setup_seen) begin
          setup_time = $realtime;
          setup_seen = 1;
        end else if (vif.penable === 1'b1 && vif.pready === 1'b1 && setup_seen) begin
          end_time = $realtime;
          end_seen = 1;
        end
      end
    end
  endtask

  task beat_side();
    while (!beat_seen) begin
      @(posedge vif.clk);
      if (vif.rst_n === 1'b1 && vif.ul_in_tvalid === 1'b1 && vif.ul_in_tready === 1'b1) begin
        beat_time = $realtime;
        beat_seen = 1;
      end
    end
  endtask
endclass

// Setup phase to PREADY of a plain APB write in core cycles, shortest of
// a few
task automatic overlap_write_cycles(output int cycles);
  cycles = 1 << 30;
  for (int i = 0; i < 4; i++) begin
    overlap_watch watch;
    int took;
    watch = new(env.vif, REG_CFG_ID);
    fork
      watch.apb_side();
      env.apb.wr(REG_CFG_ID, 32'(i));
    join
    took = int'((watch.end_time - watch.setup_time) / CLK_PERIOD);
    if (took < cycles) cycles = took;
  end
endtask

task automatic test_commit_overlap();
  localparam int TRIALS = 8;
  localparam int PRB_COUNT = 8;

  int classes[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int lo = 0;
  int hi = PRB_COUNT * 12;
  int write_cycles;
  int taken = 0;
  int refused = 0;

  env = new("commit_overlap", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 700_000;
  env.start();

  // ========================================================================
  // First slot with a plain armed commit
  // ========================================================================
  env.sc.k         = NKR_LAYERS;
  env.sc.prb_first = 0;
  env.sc.prb_count = PRB_COUNT;
  env.sc.snr_db    = 25.0;
  env.sc.rms_dbfs  = -18.0;
  env.load_pilots(lo, hi);
  env.run_next_slot(classes, 0, 1);
  env.drain();
  overlap_write_cycles(write_cycles);
  env.note($sformatf("an APB write takes at least %0d core cycles", write_cycles));

  // ========================================================================
  // Trials: the pilot symbol starts at a stepped offset into the write
  // ========================================================================
  for (int trial = 0; trial < TRIALS; trial++) begin
    overlap_watch watch;
    int offset;
    int sfn;
    int slot;
    bit [31:0] commit;
    bit [31:0] rdata;
    bit [31:0] err_bits;
    bit slverr;
    bit ok;
    bit was_taken;
    bit [31:0] v;

    watch  = new(env.vif, REG_COMMIT);
    offset = trial * (write_cycles > 2 ? write_cycles - 2 : 0) / (TRIALS - 1);
    sfn    = env.pos_sfn;
    slot   = env.pos_slot;
    commit = 32'h8000_0000 | 32'(slot << 10) | 32'(sfn);

    // Shadow set that differs from the active one in K, ZF and id
    env.sc.k  = (trial % 2 == 0) ? (NKR_LAYERS > 2 ? 2 : 1) : NKR_LAYERS;
    env.sc.zf = (trial / 2) % 2;
    env.sc.apply_gen(env.gen);
    nkr_dpi_gen_new_slot(env.gen);
    env.f_used = nkr_dpi_f_rule(nkr_dpi_gen_get(env.gen, "pilot_power"));
    env.apb.wr(REG_CFG_LAYERS, env.sc.k);
    env.apb.wr(REG_CFG_BUNDLE, env.bundle_reg(env.f_used));
    env.apb.wr(REG_CFG_ID, 32'(16 + trial));
    env.set_schedule(slot, classes);
    env.apb.wr(REG_ERR, 32'hFFFF_FFFF);

    // The design decides the order of the write and the beat; the model
    // is told that order once the design's outcome has been read
    env.imon.hold = 1;
    fork
      watch.apb_side();
      watch.beat_side();
      begin
        wait (watch.setup_seen);
        repeat (offset) @(posedge env.vif.clk);
        env.run_symbol(sfn, slot, 0, lo, hi);
      end
      begin
        env.apb.transfer(1'b1, REG_COMMIT, commit, rdata, slverr, ok);
        if (!ok || slverr) env.fail($sformatf("trial %0d: COMMIT write ok %0d PSLVERR %0d", trial, ok, slverr));
        wait (watch.beat_seen);
        repeat (64) @(posedge env.vif.clk);
        env.apb.rd(REG_ERR, err_bits);
        was_taken = err_bits[ERR_COMMIT];
        if (err_bits[ERR_COMMIT] == err_bits[ERR_CFG_LATE]) begin
          env.fail($sformatf("trial %0d: ERR 0x%08x holds %s of COMMIT and CFG_LATE", trial,
                             err_bits, err_bits[ERR_COMMIT] ? "both" : "neither"));
        end
        if (was_taken) begin
          nkr_dpi_model_apb_write(env.model, int'(REG_COMMIT), int'(commit));
          env.imon.release_held();
          taken++;
        end else begin
          env.imon.release_held();
          nkr_dpi_model_apb_write(env.model, int'(REG_COMMIT), int'(commit));
          refused++;
        end
        env.note($sformatf("trial %0d: beat %.1f ns into a %.1f ns write, commit %s", trial,
                           watch.beat_time - watch.setup_time, watch.end_time - watch.setup_time,
                           was_taken ? "taken" : "refused with CFG_LATE"));
        if (watch.beat_time < watch.setup_time || watch.beat_time > watch.end_time) begin
          env.fail($sformatf("trial %0d: first beat of the slot outside the COMMIT transfer", trial));
        end

        // Registers of that outcome against the model
        if ((longint'(err_bits) & ((1 << ERR_COMMIT) | (1 << ERR_CFG_LATE))) !=
            (nkr_dpi_model_reg(env.model, int'(REG_ERR)) & ((1 << ERR_COMMIT) | (1 << ERR_CFG_LATE)))) begin
          env.fail($sformatf("trial %0d: ERR 0x%08x, the model's 0x%08x for that order", trial,
                             err_bits, nkr_dpi_model_reg(env.model, int'(REG_ERR))));
        end
        env.apb.rd(REG_STATUS, v);
        if (longint'(v) != nkr_dpi_model_reg(env.model, int'(REG_STATUS))) begin
          env.fail($sformatf("trial %0d: STATUS 0x%08x, expected 0x%08x", trial, v,
                             nkr_dpi_model_reg(env.model, int'(REG_STATUS))));
        end

        // A refused target may or may not stay in COMMIT, so only the armed
        // bit is compared then
        env.apb.rd(REG_COMMIT, v);
        if (v[31] || (was_taken && v != (commit & 32'h7FFF))) begin
          env.fail($sformatf("trial %0d: COMMIT 0x%08x after the %s commit", trial, v,
                             was_taken ? "taken" : "refused"));
        end
        for (int a = 'h110; a <= 'h138; a += 4) begin
          env.apb.rd(16'(a), v);
          if (longint'(v) != nkr_dpi_model_reg(env.model, a)) begin
            env.fail($sformatf("trial %0d: ACTIVE 0x%04x reads 0x%08x, expected 0x%08x", trial, a,
                               v, nkr_dpi_model_reg(env.model, a)));
          end
        end
      end
    join

    // Data of the slot under whichever set is active
    env.run_symbol(sfn, slot, 1, lo, hi);
    env.advance_slot();
  end
  env.drain();

  env.note($sformatf("%0d commits taken, %0d refused with CFG_LATE", taken, refused));
  env.check_stream_counters();
  env.finish(0);
endtask

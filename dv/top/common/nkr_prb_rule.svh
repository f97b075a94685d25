// ============================================================================
// nkr_prb_rule.svh  One-PRB bundle rule and its slots
// ============================================================================

`ifndef NKR_PRB_RULE_SVH
`define NKR_PRB_RULE_SVH

// ============================================================================
// Rule of the interface datasheet, section 6.8
// ============================================================================
localparam int PRB_BURST_MAX = 13104;

// Ready time of a bundle that does not queue, in cycles from its last pilot RE
function automatic int prb_first_ready(int antennas);
  return antennas > 64 ? 800 : 600;
endfunction

// Cycles from one bundle becoming valid to the next while they queue
function automatic int prb_gen_cycles(int antennas);
  return antennas > 64 ? 172 : 90;
endfunction

// Pilot REs of one bundle of p PRBs at the legal rate
function automatic int prb_pilot_cycles(int antennas, int p);
  int re_cycles = antennas / 16 > RE_CYCLES ? antennas / 16 : RE_CYCLES;
  return 12 * p * re_cycles;
endfunction

// Ready time of the last of n bundles, from its last pilot RE
function automatic int prb_last_ready(int antennas, int p, int n);
  int queue = prb_gen_cycles(antennas) - prb_pilot_cycles(antennas, p);
  if (queue < 0) queue = 0;
  return prb_first_ready(antennas) + (n - 1) * queue;
endfunction

// Most bundles of p PRBs that are all valid before the next symbol under
// CFG_BTO bto, within the legal burst and bundle count
function automatic int prb_rule_bundles(int antennas, int prbs, int p, int bto);
  int pilot = prb_pilot_cycles(antennas, p);
  int n = prbs / 2;
  while (n > 1 && (n * pilot > PRB_BURST_MAX || prb_last_ready(antennas, p, n) > bto ||
                   n * pilot + prb_last_ready(antennas, p, n) > SYMBOL_PERIOD))
    n--;
  return n;
endfunction

// ============================================================================
// Slots
// ============================================================================
// Environment of chip 0 with BUNDLE_TO as the only interrupt
task automatic prb_begin(string name, longint max_cycles, int prb_count);
  env = new(name, u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = max_cycles;
  env.start();
  env.apb.wr(REG_IRQ_EN, 1 << ERR_BUNDLE_TO);
  env.load_pilots(0, prb_count * 12);
endtask

// A pilot of count one-PRB bundles at K = 12, starting in cycle start, and a
// data symbol right after it, then two idle symbols, which a slot of 14
// symbols always leaves
task automatic prb_run_slot(int count, int bto, bit timed, output longint start);
  int classes[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};

  env.sc.k          = 12;
  env.sc.p          = 1;
  env.sc.prb_first  = 0;
  env.sc.prb_count  = count;
  env.sc.bto        = bto;
  env.watch_weights = timed;
  env.clear_phase();
  env.configure(env.pos_sfn, env.pos_slot);
  env.set_schedule(env.pos_slot, classes);
  start = u_harness.vchip[0].cycle;
  env.run_slot(env.pos_sfn, env.pos_slot, 0, 1);
  env.advance_slot();
  while (u_harness.vchip[0].cycle - start < 4 * longint'(env.symbol_period))
    @(negedge u_harness.clk);
  env.drain();
endtask

// Exact weight-ready time of a bundle of the pilot after cycle from, from its
// last pilot RE, or -1 for a bundle that wgen never made valid
function automatic longint prb_ready(int bundle, longint from);
  if (u_harness.vchip[0].ready_from[bundle] < from) return -1;
  return u_harness.vchip[0].ready_at[bundle] - u_harness.vchip[0].ready_from[bundle];
endfunction

// Stream and bundle counters against the model, with bad bundles and their
// flagged REs moved from valid to invalid
task automatic prb_check_counters(int bad, int flagged);
  string  names[5] = '{"UL_RE_IN", "UL_RE_OUT", "UL_RE_FLAG", "BUNDLE_OK", "BUNDLE_BAD"};
  int     shift[5] = '{0, 0, flagged, -bad, bad};
  bit     [31:0] v;
  for (int n = 0; n < 5; n++) begin
    longint expected = longint'(nkr_dpi_model_figure(env.model, $sformatf("cnt%0d", n))) +
        longint'(shift[n]);
    env.apb.rd(REG_CNT_BASE + 16'(4 * n), v);
    if (longint'(v) != expected)
      env.fail($sformatf("counter %0d (%s) reads %0d, expected %0d", n, names[n], v, expected));
  end
endtask

`endif

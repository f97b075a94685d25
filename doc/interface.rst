===============================
Nekkar-MIMO Interface Datasheet
===============================

1. Function
===========

Nekkar-MIMO detects up to 16 uplink layers from ``NKR_ANTENNAS`` antennas of a
100 MHz 5G NR TDD carrier and precodes the downlink with the transposed
detector weights. It takes frequency-domain samples, estimates the channel per
bundle of PRBs from orthogonal pilots, forms regularized MMSE or zero-forcing
weights and applies them in a 256-CMAC array. Up to four chips join in a tree
through the tree ports, and only the root inverts the Gram matrix. The
arithmetic is specified bit for bit in the architecture document
(doc/architecture.rst, section 3) and the numerics document
(doc/numerics.rst).

2. Parameters
=============

The build parameters of ``nkr_top`` are listed below.

================  =======  ===========================================
parameter         default  legal values
================  =======  ===========================================
NKR_ANTENNAS      64       16, 32, 64, 128
NKR_LAYERS        16       4, 8, 16
NKR_PRBS          273      2 to 273
================  =======  ===========================================

``NKR_BEATS = NKR_ANTENNAS / 16`` beats carry one RE. The weight store
holds ``NKR_PRBS / 2`` bundles besides its spare slots, so a build needs at
least two PRBs.

Every combination of these values is a legal build. K must not exceed the
antennas of the whole tree, because the Gram matrix is then singular. The
accuracy figures of the requirements hold up to a Gram condition number of
30 dB, which a 16 by 16 Rayleigh channel (one 16-antenna chip at K = 16)
usually exceeds.

3. Ports
========

Every port except the APB group is synchronous to ``clk``. The APB group is
synchronous to ``pclk``. The ports are listed below.

================  ===  ===================  ======================================
port              dir  width                description
================  ===  ===================  ======================================
clk               in   1                    core clock, 491.52 MHz
rst_n             in   1                    core reset, active low, asynchronous
pclk              in   1                    APB clock, unrelated to clk, up to
                                            350 MHz
presetn           in   1                    APB reset, active low, asynchronous
ul_in_tvalid      in   1                    uplink input
ul_in_tready      out  1
ul_in_tdata       in   512
ul_in_tuser       in   96
ul_in_tlast       in   1                    last beat of an RE
ul_out_tvalid     out  1                    uplink output (root)
ul_out_tready     in   1
ul_out_tdata      out  512
ul_out_tuser      out  324
ul_out_tlast      out  1                    last RE of the active range
dl_in_tvalid      in   1                    downlink layer input (root)
dl_in_tready      out  1
dl_in_tdata       in   512
dl_in_tuser       in   32
dl_in_tlast       in   1                    last RE of a symbol
dl_out_tvalid     out  1                    downlink antenna output
dl_out_tready     in   1
dl_out_tdata      out  512
dl_out_tuser      out  48
dl_out_tlast      out  1                    last beat of an RE
psel              in   1                    APB3
penable           in   1
pwrite            in   1
paddr             in   16                   byte address
pwdata            in   32
prdata            out  32
pready            out  1
pslverr           out  1
irq               out  1                    level, synchronous to clk
up_tx_valid       out  1                    tree port to the parent
up_tx_ctrl        out  1                    control beat marker
up_tx_data        out  256
up_rx_valid       in   1                    tree port from the parent
up_rx_ctrl        in   1
up_rx_data        in   256
dn0_tx_*          out  1, 1, 256            tree port to child 0
dn0_rx_*          in   1, 1, 256            tree port from child 0
dn1_tx_*          out  1, 1, 256            tree port to child 1
dn1_rx_*          in   1, 1, 256            tree port from child 1
================  ===  ===================  ======================================

A tree port that its ROLE bit leaves unused (section 5.2) sends nothing and
ignores its ``*_rx_*`` inputs, so a single chip may tie those inputs low.

4. Streams
==========

4.1 Symbol tag
--------------

Every stream carries the 31-bit tag shown below.

=======  ==========  ============================================
bits     field       meaning
=======  ==========  ============================================
3:0      symbol      symbol in the slot, 0 to 13
8:4      slot        slot in the frame, 0 to 19
18:9     sfn         system frame number, 0 to 1023
30:19    sc          subcarrier, 0 to 3,275
=======  ==========  ============================================

A generation is the {sfn, slot, symbol} of a pilot symbol, so weights never
pass for those of another frame.

4.2 Uplink input
----------------

An RE is ``NKR_BEATS`` beats, antennas 16b to 16b+15 in beat b. Antenna lane i
of a beat is ``tdata[32i+31:32i]`` as {Q[15:0], I[15:0]} in two's complement.
TLAST marks the last beat of every RE. TUSER is the same on every beat of an
RE and is laid out as follows.

=======  ==========  ============================================
bits     field       meaning
=======  ==========  ============================================
30:0     tag         section 4.1
31       reserved    zero
95:32    gain        lane i gain exponent at [35+4i:32+4i], 0 to 15
=======  ==========  ============================================

The sample's value is ``tdata * 2^gain`` and is aligned to the reference
exponent CFG_GAIN as the architecture document states (section 3.1).

``ul_in_tready`` is high except while ``rst_n`` is low or the core reset
synchronizer has not released, so the input is never stalled.

4.3 Legal input timing
----------------------

The uplink input must follow these rules.

* At most one RE every four cycles.
* A symbol's REs arrive as one burst in increasing subcarrier order within the
  active PRB range, followed by an idle gap, in a symbol period of 17,536
  cycles, as an FFT output is.
* Symbols of a slot arrive in order. A new slot starts with its symbol 0 or
  with its first uplink symbol.
* A downlink symbol finishes its intake before the next pilot symbol's burst
  reaches its subcarriers.

The block detects and flags these violations: an RE with fewer or more beats
than ``NKR_BEATS`` (FRAMING, the RE is padded with zero beats or cut to
``NKR_BEATS`` beats and yields exactly one output), a subcarrier that does not
increase within a symbol (FRAMING), and a subcarrier outside the active range
(RANGE, FRAMING error bit). An RE rate above one every four cycles can overflow
the input FIFO, which drops whole REs and raises FIFO_OVF. A burst longer than
13,104 cycles is not detected but may delay weight generation past the
deadline.

The channel estimator holds a bundle in one of four contexts from its first
pilot RE to the end of its estimation, and in one of two accumulators until
its sums are read, which legal input never exhausts. A bundle whose first RE
finds no free context or accumulator, which only pilot REs above the legal
rate or with missing subcarriers can cause, is not estimated. It sets FRAMING
in ERR without a count, takes no weight-store slot, and its data REs are
output as zeros with INVALID.

4.4 Uplink output
-----------------

Every uplink data RE yields exactly one output beat, in input order. Layer l
is ``tdata[32l+31:32l]`` as {Q, I}, with value ``o * 2^(E - 15)`` symbols for
the block exponent E. Layers at or above K are zero. TLAST marks the RE whose
subcarrier is the last of the active range. TUSER is laid out as follows.

=========  ==========  ================================================
bits       field       meaning
=========  ==========  ================================================
30:0       tag         tag of the input RE
31         reserved    zero
35:32      exp         block exponent E, 0 to 15
51:36      flags       RE flags, section 4.5
67:52      noise       bundle noise variance, UF16 with bias 0
323:68     sinr        layer l SINR at [83+16l:68+16l], UF16 bias 15
=========  ==========  ================================================

The unsigned float UF16 holds ``{exp[4:0], mant[10:0]}`` with value
``(1 + mant/2048) * 2^(exp - bias)`` for exp above zero and
``mant/2048 * 2^(1 - bias)`` for exp zero. The noise variance is in input LSB
squared after gain alignment. The SINR is linear.

When ``ul_out_tready`` is low, output REs wait in a buffer of 64 REs. An RE
that finds the buffer full is dropped, UL_OVF is raised and counted.

4.5 RE flags
------------

Each set flag names a condition of the RE or of its bundle.

===  ===========  ==================================================
bit  name         meaning
===  ===========  ==================================================
0    NO_WEIGHTS   no pilot of the RE's slot started before its symbol
1    INVALID      the bundle is invalid or timed out, found no free
                  weight-store slot (NO_SLOT), or the pilot of its
                  generation never opened it
2    GEN_MISM     the weight store no longer holds the generation
                  or the bundle
3    FRAMING      short, long or out-of-order RE
4    IN_SAT       an input sample of the RE saturated
5    ILL_COND     ZF pivot clamped in the bundle
6    NEAR_SING    MMSE pivot near singular in the bundle
7    MERGE_TO     a child's partial timed out
8    EST_SAT      an estimate of the bundle saturated
9    WEIGHT_SAT   a weight of the bundle saturated
10   OUT_SAT      an output mantissa was clamped
11   RANGE        subcarrier outside the active range
===  ===========  ==================================================

An RE with NO_WEIGHTS, INVALID, GEN_MISM, FRAMING or RANGE is output as zeros
with E = 0. It is never detected with weights of another bundle or
generation.

4.6 Downlink streams
--------------------

The downlink input at the root carries one RE a beat. Layer l is
``tdata[32l+31:32l]`` as {Q[15:0], I[15:0]} in two's complement, and layers at
or above the generation's K are ignored. ``tuser[30:0]`` holds the tag and
``tuser[31]`` is reserved. TLAST marks the last RE of a symbol. A new symbol
starts at the RE after a TLAST or at an RE whose frame, slot or symbol differs
from the previous RE. The REs of a symbol must arrive in increasing subcarrier
order. A bundle whose REs come back after another bundle's REs is loaded
again and may find its weights gone (GEN_MISM).

Each symbol is precoded with the newest generation whose pilot had completed
when its first RE was accepted, as the architecture document states (sections
3.8 and 6). The symbol is bound at the root, and its generation travels with
the layer frames to the other chips of a tree. The generation depends on the
gap g, in ``clk`` cycles from the cycle in which the root accepts the last
beat of a pilot's last RE at ``ul_in`` to the cycle in which it accepts the
symbol's first RE at ``dl_in``, as listed below. The rule holds for a pilot
whose last RE is the last subcarrier of the active range. It does not depend
on when the root's inverse comes back, because a bound symbol waits for
weights that are still on their way. On a tree whose chips take their input
up to s cycles after the root, within the skew of section 5.5, the first row
becomes ``g >= s + 16``, so that the pilot has ended on every chip when the
root binds the symbol. With s = 0 this is the rule of the table.

=============  ================================================
gap            generation of the symbol
=============  ================================================
g >= 16        the pilot's
g < 16         the pilot's or the one before (either is
               correct)
=============  ================================================

Below ``s + 16`` on a skewed tree the root binds as the table gives. The
other chips then precode the symbol with the generation that the root bound,
or output its REs as zeros with NO_WEIGHTS, GEN_MISM or INVALID, never with
the weights of another generation. A chip that has not started the pilot
when the symbol's layer frames reach it does not yet hold the generation and
gives GEN_MISM (``make test-tree_skew_bind``, a skew of 2,000 cycles and a
gap of 30).

The pilot supersedes the generation before, so a symbol bound to that
generation is precoded with its weights only where the store still holds
them, for example in a bundle that an earlier symbol has yet to output. Its
other REs are output as zeros with GEN_MISM, and every RE with NO_WEIGHTS when
no pilot had completed since the core reset.

An RE is accepted while the downlink queue has room, and the first RE of a
symbol also needs one of the two pin contexts, which is freed once the last RE
of its symbol has been issued to the array. Otherwise the input is held with
``dl_in_tready`` low, for example while uplink data bursts use the array or
while two earlier symbols hold both contexts behind a stalled output. It is
ignored, with ``dl_in_tready`` low, while the DL enable bit of ROLE is clear
and on a chip that is not the root.

Every accepted RE yields exactly ``NKR_BEATS`` output beats, in input order,
on every chip. Antenna 16b + i is lane i of beat b, ``tdata[32i+31:32i]`` as
{Q, I}, and TLAST marks beat ``NKR_BEATS - 1``. The output waits while
``dl_out_tready`` is low and holds its beat, and nothing is dropped.

The downlink holds at most ``22 + 16 / NKR_BEATS`` REs that have been accepted
and not yet output in full (38 at 16 antennas, 26 at 64). These are a queue of
16 REs in front of the weight loads, six pipeline registers and 16 output
beats. Up to that many REs are therefore accepted before the first output beat
of a symbol, for example while the weights of its first bundle are loaded.

The output TUSER is laid out as follows.

=======  ==========  ================================================
bits     field       meaning
=======  ==========  ================================================
30:0     tag         tag of the input RE
31       reserved    zero
39:32    flags       downlink flags, listed below
47:40    reserved    zero
=======  ==========  ================================================

The downlink flags are listed below. An RE with any of the bits 0, 1, 2 or 4
is output as zeros on every beat and never with weights of another bundle or
generation.

===  ===========  ==================================================
bit  name         meaning
===  ===========  ==================================================
0    NO_WEIGHTS   no pilot had completed since the core reset
1    INVALID      the bundle of the bound generation is invalid or
                  timed out, or that generation's pilot never
                  opened it
2    GEN_MISM     the bound generation is not in the weight store,
                  or no longer holds the bundle
3    SAT          a sample of this beat or a layer symbol of its RE
                  was clamped (architecture document, section 3.8)
4    FRAMING      the subcarrier lies outside the active PRB range of
                  the bound generation
===  ===========  ==================================================

A chip that is not the root takes the REs from the downlink layer frames of
its parent port. A frame is three beats (architecture document, section
4.7.1). A frame that ends with fewer or more beats, as a frame cut by a link
session flush can, is dropped whole and sets FRAMING in ERR. It is not counted
in DL_RE_IN and yields no output.

The errors NO_WEIGHTS, GEN_MISM, FRAMING and DL_SAT of the ERR register, the
counters DL_RE_IN, DL_RE_OUT and DL_SAT and the per-antenna DL_SAT a registers
report the downlink. The FRAMING counter counts uplink REs alone, so a
downlink RE with FRAMING and a dropped layer frame are seen in ERR, and the RE
also in its flags.

5. Tree port
============

5.1 Frames and merging
----------------------

The tree port's beat, frame and control formats, its credit, acknowledgement,
replay and epoch rules are specified in the tree port document
(doc/tree_port.rst). Frames of the Gram and inverse channels carry the beat
streams of the architecture document (sections 4.5 and 4.6) unchanged, so a
Gram frame sequence holds one tag beat and ``NKR_GB_BEATS`` body beats for
each bundle, and an inverse sequence one tag beat and ``NKR_IB_BEATS`` body
beats. A Gram tag beat carries the configuration id, and a child whose id
differs from the root's makes the bundle incomplete.

Every chip waits for each enabled child's Gram frame of a bundle for up to
CFG_CTO cycles from the first arrival of that bundle, local or child, and then
sends the bundle on with INCOMPLETE and raises CHILD_TO. A local bundle
arrives when che has finished it, or when gram could have started to read it
had no merge entry been held, whichever is later, and a child's frame when
its tag reaches the chip. The cycles that an arrival then waits for one of
gram's four merge entries, while each entry holds a bundle that waits for a
source not on its way, count against its CFG_CTO. The time that it spends
behind gram's reads of earlier bundles or its output does not count, because
the children's frames of the bundle are as late. A bundle whose CFG_CTO has run out by the time it gets
an entry is closed as soon as its local sum is in, so the bundles of a pilot
that a child missed close one after another at the pace of gram and inv.
The last of 74 one-PRB bundles closed 5,417 cycles after the pilot's last
beat on two 64-antenna chips (``make test-tree_child_miss``, a64_l16_c2,
seed 1), and every data RE of that slot left the root as zeros with
INVALID. The root answers a
bundle with INVALID or INCOMPLETE by an inverse tag beat that carries INVALID
and no body beats, so the bundle is invalid on every chip that holds it and
its data REs leave the root as zeros with INVALID. post waits for each enabled
child's partial of an RE for up to CFG_MTO cycles from the RE's arrival from
mac, and an RE that is not complete by then leaves as zeros with MERGE_TO. A
child frame or partial older than the one awaited is dropped with STALE.

After a core reset a chip drops every child Gram frame whose tag arrives
before che has finished its first bundle since the reset. Under the skew rule
of section 5.5 no frame of the chip's own first generation can arrive before
then, so such a frame comes from before the reset. The generation of that
first bundle is kept, and until the chip sends its first merged bundle a
child Gram frame of an older generation is dropped in the same way, because
it comes from a pilot that the chip missed and no local sum will join it.
Each dropped frame raises STALE and counts once in the STALE counter. Nothing
of it leaves the chip, so its bundle times out with BUNDLE_TO on the chips
that hold it. A reset chip therefore costs the tree no more than the slot of
its reset. Every bundle of the first slot whose pilot starts after the chip
is out of reset, its tree ports are up again and the Gram frames that its
children queued meanwhile have reached it, is valid on every chip. Those
frames are at most one a bundle of the pilot that the reset cut, and they
arrive at the rate of the port, one frame in ``NKR_GB_BEATS + 1`` cycles or
more.

A chip that misses a pilot symbol holds no generation for that slot. Its own
data REs of the slot carry NO_WEIGHTS, it raises NO_WEIGHTS, and it counts no
bundle of the slot in BUNDLE_OK or BUNDLE_BAD. post takes the NO_WEIGHTS,
INVALID or GEN_MISM of a child's partial as INVALID when the local RE carries
none of the three, and drops them when it carries one. When a child misses
the pilot, the REs of the slot therefore leave the root with INVALID alone,
and the root counts the bundles in BUNDLE_BAD.

Every chip checks the length of each inverse frame it takes. A tag beat with
INVALID ends its frame, and any other tag beat is followed by exactly
``NKR_IB_BEATS`` body beats. A frame that ends early or runs long leaves its
bundle invalid with the estimates in place, and the beats past the expected
end are skipped up to the next last beat.

5.2 Roles
---------

The ROLE register sets the part a chip plays in the tree. The root has the
root bit set and the parent enable bit clear. Every other chip has the parent
enable bit set and the root bit clear. A child enable bit is set for each
downward port with a chip attached. One chip of a tree is the root, and only
the root drives the uplink output and takes the downlink layer input. Every
chip needs the UL and DL enable bits, because each takes its own uplink input
and drives its own downlink output.

In the testbench harness chip 0 is the root and chip 1 is child 0 of the
root. With four chips, chip 2 is child 1 of the root and chip 3 is child 0 of
chip 1. The ROLE values for the harness are given in the following table.

=====  ======  ======  ==============
chips  chip    ROLE    ports used
=====  ======  ======  ==============
1      0       0x301   none
2      0       0x305   dn0
2      1       0x302   up
4      0       0x30D   dn0, dn1
4      1       0x306   up, dn0
4      2, 3    0x302   up
=====  ======  ======  ==============

A port takes its enable one cycle after the ROLE write. A port whose bit is
clear is held as after a core reset, and setting the bit again starts a new
link session, so ROLE is written before traffic starts. Under traffic two
kinds of ROLE write are allowed. The enable bit of a lost child may be
cleared at any time, and the UL and DL enable bits may change while their
input is between symbols. Uplink symbols that arrive while the UL enable bit
is clear are ignored. Any other ROLE write under traffic is forbidden, and so
is a change of the UL enable bit inside an RE. The inverse and
downlink layer streams go to every enabled child in the same cycle, so a slow
child holds both streams, and with them the chip's own weight generation.

A child port whose partner is down does not hold them. The port counts as down
while it is not in UP or its partner has gone silent (tree port document,
section 12.2). A packet of either stream that starts while the port is down is
dropped for that port, and a packet already under way is cut there as soon as
the port cannot take its next beat. Each dropped or cut packet raises
LINK_DOWN. The streams therefore wait at most until the port is found down.
The lost child misses the inverse and layer frames sent in the meantime, and
the bundles of the missed inverse frames time out there. Software clears the
enable bit of a child that is lost.

5.3 Antennas
------------

A chip owns the antennas of its own uplink input and downlink output and holds
no antenna number. Chip c of the harness owns array antennas
c * NKR_ANTENNAS to (c + 1) * NKR_ANTENNAS - 1, so lane i of beat b on chip c
is array antenna c * NKR_ANTENNAS + 16b + i in both directions, and CAL a of
chip c calibrates that chip's antenna a. The root's uplink output is
bit-identical to that of one chip built for all antennas of the tree, whatever
the assignment, because partial sums are exact or rounded per 16-antenna beat
and are added modulo 2^44 and 2^24.

5.4 Starting a tree
-------------------

A tree is started in the following order:

1. Reset the core and APB of every chip.
2. Write ROLE on every chip, in any order. Each enabled port leaves QUIET
   after 1,024 cycles and comes up once its partner is enabled. Poll STATUS on
   every chip until each enabled port reads link up (bit 0 for the parent
   port, bits 1 and 2 for the child ports). With 50-cycle hops the harness
   links are up within 1,400 cycles of the first ROLE write.
3. Write the same shadow set, pilot table and slot schedule to every chip and
   arm COMMIT with the same target on every chip (section 6.2).
4. Start the uplink input of every chip with the same REs in the same order.
   The harness drives the beats of an RE to every chip in the same cycles. A
   child's partial must reach its parent within CFG_MTO cycles of the
   parent's own RE and its Gram frame within CFG_CTO cycles, or the RE or
   bundle times out (section 5.1). Section 5.5 gives the skew between the
   chips' inputs that this allows.
5. Send downlink layer symbols to the root only. Every chip drives the
   downlink output of its own antennas.

5.5 Input skew
--------------

The chips of a tree need not take an RE's beats in the same cycles. A chip
that takes its uplink input s cycles after its parent is served as on a tree
without skew when

``s <= min(CFG_CTO, CFG_MTO, 248 * c) - 250``, with ``c = max(4, NKR_BEATS)``,

which is 742 cycles at the reset timeouts up to 64 antennas. The bound comes
from three limits. The child's Gram frame of a bundle must reach the parent
within CFG_CTO cycles of the parent's own sum, its partial of an RE within
CFG_MTO cycles of the parent's own RE (section 5.1), and post treats its
oldest RE as late once its alignment buffer holds 248 REs (architecture
document, section 4.8), which at the legal rate is ``248 * c`` cycles of
input. The allowance of 250 cycles covers one hop of 50 cycles with the
framing of partials and Gram frames. On a tree of depth two the rule is
applied at the root to the skew of the deepest leaf behind the root, with
500 cycles in place of 250, which is 492 cycles at the reset timeouts. A
chip that takes its input earlier than its parent is not covered by the
rule.

The root's weights wait for the child's Gram frames, so they become ready up
to s cycles later than on a tree without skew. CFG_BTO must cover that, and
the 2 us weight deadline holds only without skew. The downlink bind gap under
skew is given in section 4.6. ``make test-tree_skew_bind`` runs a skew of
742 cycles on a16_l4_c2 and 492 on a16_l4_c4 at the reset timeouts over a
data burst of 288 REs, and 300 cycles with CFG_CTO and CFG_MTO at 550 and
800, with every output RE equal to the model. On a16_l4_c4 every chip but
the root has the same skew, so the leaf under chip 1 has none behind its own
parent. Outside the rule, ``NKR_RUN_ARGS=+skew=1000 make
test-tree_skew_bind`` on a16_l4_c2 sends the first REs of the burst out as
zeros with MERGE_TO once the alignment buffer fills, and a skew of 850 cycles
still passed.

6. Registers
============

6.1 Map
-------

Registers are 32 bits wide at word-aligned byte addresses. Unused bits read
zero and ignore writes. An access to an address not listed gets PSLVERR and
reads zero. The map is given below.

=============  ===============  ====  =========================================
address        name             type  content
=============  ===============  ====  =========================================
0x0000         ID               RO    0x4E4B5231
0x0004         BUILD            RO    [7:0] antennas, [12:8] layers,
                                      [24:16] PRBs
0x0008         ROLE             RW    [0] root, [1] parent enable, [2] child 0
                                      enable, [3] child 1 enable, [8] UL
                                      enable, [9] DL enable
0x0010         CFG_LAYERS       SH    [4:0] K, 1 to NKR_LAYERS
0x0014         CFG_PRB          SH    [8:0] first PRB, [24:16] PRB count
0x0018         CFG_BUNDLE       SH    [2:0] P, [10:8] L, [16] ZF, [26:24] F
0x001C         CFG_GAIN         SH    [3:0] reference gain exponent
0x0020         CFG_FLOOR        SH    [15:0] noise floor, UF16 bias 0
0x0024         CFG_ZF_TH        SH    [15:0] ZF pivot threshold, Q0.16
0x0028         CFG_MM_TH        SH    [15:0] MMSE threshold, Q8.8 of sigma^2
0x002C         CFG_ID           SH    [7:0] configuration id
0x0030         CFG_BTO          SH    [15:0] bundle timeout, cycles
0x0034         CFG_CTO          SH    [15:0] child timeout, cycles
0x0038         CFG_MTO          SH    [15:0] merge timeout, cycles
0x003C         COMMIT           RW    [9:0] target sfn, [14:10] target slot,
                                      [31] armed
0x0040         STATUS           RO    [3:0] port in UP (up, dn0, dn1,
                                      spare), [8] commit armed
0x0044         ERR              W1C   sticky error bits, section 6.4
0x0048         IRQ_EN           RW    interrupt enables, one per ERR bit
0x004C         IRQ_STATUS       RO    ERR and IRQ_EN
0x0050         PWR_SYM          RO    [18:0] {sfn, slot, symbol} measured,
                                      a read latches the three below
0x0054         PWR_LO           RO    power sum [31:0]
0x0058         PWR_HI           RO    power sum [47:32]
0x005C         PWR_COUNT        RO    samples in the sum
0x0080+4n      CNT n            RC    event counter n < 17, section 6.5
0x0110-0x0138  ACTIVE           RO    active copy of 0x0010 to 0x0038
0x0400+4s      SCHED s          RW    slot s < 20, symbol y class at
                                      [2y+1:2y]
0x0800+4a      SAT a            RC    antenna a < NKR_ANTENNAS saturation
                                      count, 16 bits
0x0C00+4a      DL_SAT a         RC    antenna a < NKR_ANTENNAS downlink
                                      saturation count, 16 bits
0x4000+4k      PILOT k          RW    k < 4096, {Q[31:16], I[15:0]} Q1.14
0x8000+4a      CAL a            RW    a < NKR_ANTENNAS, {Q[31:16], I[15:0]}
                                      Q1.14, resets to 1.0 (0x00004000)
=============  ===============  ====  =========================================

Types: RO read only, RW read and write, SH shadowed (read returns the
shadow), W1C write one to clear, RC read returns the count and any write
clears it. A write to an RO register is ignored and completes without
PSLVERR.

A STATUS link bit is set while its port is in UP. A port whose partner has
gone silent for ``NKR_LINK_DOWN_CYC`` cycles raises LINK_DOWN and stays in
UP, so silence alone leaves its bit set (tree port document, section 8).

The reset values of the active and shadow sets are K = NKR_LAYERS, PRBs 0 to
NKR_PRBS - 1,
P = 2, L = 4, ZF = 0, F = 4, gain reference 0, floor 1.0, ZF threshold
0x0010, MMSE threshold 64.0, id 0, a bundle timeout of 32,768 cycles (section
6.7) and child and merge timeouts of 4,096 cycles. ROLE resets to zero, so the
block ignores uplink input until software sets the root and UL enable bits.

The MMSE threshold's reset value flags a bundle with two identical users at
every K up to 16 with P = 2 and up to 11 with P = 1, and no bundle of use case
1. A bundle with K = 12 * P has no noise degrees of freedom, so its noise
variance is the floor and NEAR_SING cannot be relied on there.

6.2 Configuration commit
------------------------

Software writes the shadowed registers in any order and then writes COMMIT
with the target frame and slot and the armed bit. The commit is taken at the
first uplink beat whose sfn and slot equal the target. A COMMIT write with the
armed bit clear disarms a pending commit. The shadow set is then
checked and, if legal, becomes the active set for that beat and every later
one. The armed bit clears and the COMMIT event bit of ERR is set. An illegal
set is refused: the old active set stays, CFG_ILLEGAL is set and the armed bit
clears. A set is legal when

* 1 <= K <= NKR_LAYERS and K <= 12 * min(P, count),
* L is 2 or 4, P is 1, 2 or 4, 1 <= F <= 6,
* count >= 1, first + count <= NKR_PRBS,
* ``max(1, floor(count / P)) <= NKR_BUNDLES``.

A target equal to the slot in progress is refused when COMMIT is written,
because that slot has already started with the old set. The armed bit is
cleared, so the refused write also cancels a commit armed before it. CFG_LATE
is set and the active set is unchanged. The slot in progress
is the sfn and slot of the latest uplink beat that started a slot. There is
none after a core reset until the first uplink beat. Any other target is armed
and is taken when its frame and slot come round, which for a slot that has
just passed is 1,024 frames later. A COMMIT write whose APB transfer overlaps
the first beat of its target slot is either taken at that beat or refused
with CFG_LATE, and both outcomes are correct.

Every chip of a tree must be armed with the same target, so all chips switch
at the same slot. The configuration id travels with the Gram frames, and a
child that committed a different id makes the bundle incomplete rather than
mixing configurations. The estimate scale F must be the same on every chip.

Software chooses F from the power meter. With ``P_in`` the mean sample power
of a pilot symbol (PWR_HI and PWR_LO divided by PWR_COUNT) in aligned input
LSB squared, F is ``min(6, max(1, floor(15 - log2(P_in) / 2)))``. This covers
the input range of -6 to -42 dBFS as the table below shows, with dBFS taken
against a full-scale power of 2^30.

=========================  ===  ===================
P_in                       F    input level
=========================  ===  ===================
above 2^26                 1    above -12 dBFS
2^24 < P_in <= 2^26        2    -18 to -12 dBFS
2^22 < P_in <= 2^24        3    -24 to -18 dBFS
2^20 < P_in <= 2^22        4    -30 to -24 dBFS
2^18 < P_in <= 2^20        5    -36 to -30 dBFS
2^18 and below             6    below -36 dBFS
=========================  ===  ===================

6.3 Slot schedule table
-----------------------

Each symbol of each of the 20 slots has a class: 0 not uplink, 1 uplink
data, 2 uplink pilot, 3 downlink. A pilot symbol carries every layer and
starts a new generation. A data symbol uses the generation of the latest pilot
of its own slot that started before it. A data symbol with no such pilot is
output as zeros with NO_WEIGHTS. Symbols of class 0 and 3 on the uplink input
are dropped. The table resets to zero.

6.4 Errors and interrupts
-------------------------

ERR holds one sticky bit per error, listed below. ``irq`` is high while any
bit of IRQ_STATUS is set.

===  ============  ==============================================
bit  name          set when
===  ============  ==============================================
0    FRAMING       an RE failed a framing check
1    IN_SAT        an input sample saturated
2    EST_SAT       a channel estimate saturated
3    CFG_ILLEGAL   an armed commit found an illegal shadow set
4    NO_SLOT       the weight store had no free slot for a bundle
5    BUNDLE_TO     a bundle was not valid in time
6    CHILD_TO      a child's Gram timed out
7    STALE         a stale child frame was dropped
8    MERGE_TO      a child's partial timed out
9    ZF_ILL        a ZF pivot was clamped (root only)
10   MMSE_SING     an MMSE pivot was near singular (root only)
11   WEIGHT_SAT    a weight saturated
12   GEN_MISM      a load found its generation overwritten
13   LINK_CRC      a tree frame failed its CRC
14   REPLAY        a tree port replayed
15   LINK_DOWN     a tree port lost its partner
16   UL_OVF        an uplink output RE was dropped
17   FIFO_OVF      an input RE was dropped
18   DL_SAT        a downlink beat carried SAT
19   NO_WEIGHTS    a data RE had no generation
20   COMMIT        an armed commit was taken (event)
21   CFG_MISM      a child's configuration id differed
22   CFG_LATE      a COMMIT write named the slot in progress
23   PILOT_UNSET   a pilot RE found its pilot table entry unwritten
24   STALE_EPOCH   a tree port dropped a frame of another link
                   session
===  ============  ==============================================

On a tree the pivots are formed at the root, so only the root raises ZF_ILL
and MMSE_SING. The other chips carry ILL_COND and NEAR_SING in the flags of
their REs (section 4.5) and leave both ERR bits clear.

6.5 Counters
------------

Counters are 32 bits and saturate at the maximum. They are listed below.

===  ============  ==============================================
n    name          counts
===  ============  ==============================================
0    UL_RE_IN      uplink REs accepted (all classes)
1    UL_RE_OUT     uplink REs output
2    UL_RE_FLAG    uplink REs output with any flag of bits 0 to 3,
                   7 or 11
3    BUNDLE_OK     bundles that became valid
4    BUNDLE_BAD    bundles that became invalid
5    EST_SAT       bundles with a saturated estimate
6    WEIGHT_SAT    bundles with a saturated weight
7    STALE         stale child frames
8    UL_OVF        dropped uplink output REs
9    CRC           tree frames with CRC errors
10   REPLAY        tree port replays
11   DL_RE_IN      downlink REs accepted
12   DL_RE_OUT     downlink REs output
13   FRAMING       uplink REs with framing errors
14   FIFO_OVF      dropped input REs
15   DL_SAT        downlink beats with SAT
16   STALE_EPOCH   frames of another link session dropped, once a
                   cycle for the three tree ports together
===  ============  ==============================================

UL_RE_OUT and UL_RE_FLAG count the REs that leave post. On the root these are
the REs output on ``ul_out``. On any other chip they are the REs whose merged
partials are passed to the tree port towards the parent, and they stay at zero
while the parent enable bit of ROLE is clear.

SAT a and DL_SAT a count the REs in which antenna a saturated, at the uplink
input (section 4.2 and the architecture document, section 3.1) and at the
downlink output (section 4.6). Each counts an antenna once an RE and stops at
65,535. A clamped layer symbol sets SAT without counting in DL_SAT a.

6.6 APB transfer time
---------------------

Every APB transfer ends with PREADY at most 10 ``pclk`` cycles plus 24 ``clk``
cycles after its setup phase, pilot table accesses included, when the core is
out of reset. The bound holds for the first transfer after an APB reset and
for a transfer that meets pilot traffic, because a pilot RE's table lookup
delays a table access by one cycle at most. The first transfer after a core
reset waits until the bridge has seen the core down and up again, and takes
up to 12 ``pclk`` cycles plus 24 ``clk`` cycles.

6.7 Bundle timeout
------------------

A bundle's timeout starts in the cycle in which the last beat of its last
pilot RE is accepted at ``ul_in``. Its weights count as ready when the weight
store marks the bundle valid. The outcome depends on the ready time t, in
``clk`` cycles from that beat, and on the active CFG_BTO value T, as follows.

========================================  ==================================
ready time                                outcome
========================================  ==================================
t <= T                                    the bundle is valid
T < t <= T + NKR_WST_SLOTS + 4            valid, or invalid with BUNDLE_TO
                                          (either is correct)
t > T + NKR_WST_SLOTS + 4                 invalid with BUNDLE_TO
========================================  ==================================

The data REs of an invalid bundle are output as zeros with INVALID. The
window exists because the store checks one slot a cycle in turn.

CFG_BTO resets to 32,768 cycles, which is longer than the ready time of every
bundle of a legal configuration, so the reset value never times out a bundle
whose weights are still on their way. The longest ready times come with
one-PRB bundles, whose pilot REs arrive faster than the chip finishes their
weights, so the bundles of a pilot symbol queue in the weight store and the
last ones wait for all the others. The last of 136 one-PRB bundles, the most
that a legal set allows at 273 PRBs, is ready 5,575 cycles after its last
pilot RE at 64 antennas and 9,238 cycles at 128 antennas, as read from
BUNDLE_OK with up to 49 cycles of polling delay
(``make test-bundles_1prb_full``, seed 1, with the reset value). On two
64-antenna chips the child's last bundle is ready after 5,719 cycles in the
same test, which requires every bundle to become valid on every chip.

A bundle whose weights never come, for example because a tree link was cut,
still times out T cycles after its last pilot RE. Its data REs wait at the head of the input FIFO until then, and the
REs that arrive once the FIFO is full are dropped with FIFO_OVF, so a stall can
cost up to T cycles of input. Bundles of two or more PRBs do not queue, and
where every bundle has two or more PRBs software can lower CFG_BTO to shorten
that loss.

Such a bundle keeps its weight-store slot until it times out, also when a
newer pilot supersedes its generation, for example on a child whose parent
was reset after the child took the pilot. A pilot that starts less than
CFG_BTO after it can therefore find fewer free slots than it has bundles,
out of the ``NKR_BUNDLES + 8`` slots of the store. Its bundles take the free
slots in bundle order, and each bundle that finds none is refused. A refused
bundle is invalid at once, raises NO_SLOT (and ``irq`` when enabled), counts
in BUNDLE_BAD, and its data REs leave as zeros with INVALID. On a tree it
goes up the tree as an invalid bundle, as a bundle that che closes invalid
does, so the root answers it INVALID without waiting for CFG_CTO, raises no
CHILD_TO and counts it in BUNDLE_BAD as well. The held bundles time out
later, each at its own time, with BUNDLE_TO and a count in BUNDLE_BAD. ``make
test-tree_slot_held`` reaches this on two chips.
Two pilots can meet in this way even with one pilot a slot, for example on
symbol 13 of one slot and symbol 0 of the next.

6.8 Data symbol after the pilot
-------------------------------

A data symbol that follows its pilot symbol at once is detected with every
bundle valid and no RE waiting when the last bundle of the pilot is valid
within CFG_BTO and before the data symbol starts. The configurations for which
this holds are given below. A data symbol that comes later has more time.

The limit follows from the array time of the bundles. The pilot REs of a
bundle of P PRBs take ``12 * P * c`` cycles at the legal rate, with
``c = max(4, NKR_BEATS)``, which is 48 P cycles up to 64 antennas and 96 P at
128. Weight generation costs ``16 + NKR_ANTENNAS`` array cycles a bundle
(architecture document, section 4.9) and inv accepts a bundle every 80
cycles (section 7 there), so the chip makes at best one bundle valid every
``max(80, 16 + NKR_ANTENNAS)`` cycles. While pilot REs still arrive, che's
writes take the weight store's port first, and the interval W between
bundles becoming valid was measured at 89 cycles at 64 antennas and 171 at
128 (81 and 145 once the pilot has ended). The rule uses W = 90 and 172.
Where W is longer than the pilot REs of a bundle, which holds for one-PRB
bundles in every build, the bundles queue and bundle i of the pilot (from 0)
is ready

``t_i = t_0 + i * (W - 12 * P * c)``

cycles after its own last pilot RE. t_0 is the ready time of a bundle that
does not queue, measured at 572 cycles at 64 antennas and 758 at 128 on one
chip, and taken as 600 and 800. During a data burst at 64 and 128 antennas
detection uses every array cycle (architecture document, section 6), so a
bundle that is not valid when the data symbol starts gets no array time until
the burst ends. With N active PRBs in n bundles the rule is

* ``t_(n-1) <= CFG_BTO``, and
* ``12 * N * c + t_(n-1) <= 17,536``, the symbol period,

besides ``n <= NKR_BUNDLES`` and a pilot burst of at most 13,104 cycles.
W and t_0 were read from the exact weight-ready times of 136 one-PRB bundles
in ``make test-bundles_1prb_inside`` (seed 1) with ``NKR_RUN_ARGS`` set to
``+prbs=136 +bto=17000 +verbose`` on a64_l16_c1 and ``+prbs=136 +bto=16384
+verbose`` on a128_l16_c1, where the run fails because 136 bundles lie
outside the rule. They were not measured at 16 and 32 antennas, where inv's
acceptance bounds W and the 64-antenna figures are used.

The limits for 16-layer builds on one chip are listed below. In a tree, t_0
grows by the hops of the weight budget (architecture document, section 7).

=====  ==========  ==========  =====  ======================  ============
P      antennas    pilot REs   W      last bundle ready       most active
                   a bundle           t_(n-1)                 PRBs N
=====  ==========  ==========  =====  ======================  ============
1      16, 32, 64  48          90     600 + 42 (n - 1)        NKR_BUNDLES
1      128         96          172    800 + 76 (n - 1)        97
2      16, 32, 64  96          90     600                     NKR_PRBS
2      128         192         172    800                     136
4      16, 32, 64  192         90     600                     NKR_PRBS
4      128         384         172    800                     136
=====  ==========  ==========  =====  ======================  ============

Every count of the last column fits the reset value of CFG_BTO. At 128
antennas the 136 PRBs are the most that a 13,104-cycle burst carries. With
CFG_BTO at the 2 us deadline of 983 cycles the first condition allows 10
one-PRB bundles at 64 antennas and 3 at 128. ``make
test-bundles_1prb_inside`` runs the largest one-PRB count that the rule
allows, 10 PRBs at CFG_BTO 983 on a64_l16_c1 and 97 PRBs at CFG_BTO 16,384 on
a128_l16_c1.

Outside the rule the last bundles of the pilot are not valid when their data
REs arrive. When ``CFG_BTO + NKR_WST_SLOTS + 4 <= 17,536 - 12 * P * c`` they
have timed out by then (section 6.7). Their data REs are output at once as
zeros with INVALID and counted in UL_RE_FLAG, the bundles are counted in
BUNDLE_BAD, and BUNDLE_TO is set in ERR and raises ``irq`` when enabled.
Every other RE is detected exactly, no RE waits or is lost, and the weights
that wgen finishes for a timed-out bundle are never used. At 128 antennas,
136 one-PRB bundles under CFG_BTO 16,384 leave bundles 103 to 135 invalid,
and at 64 antennas under CFG_BTO 983 bundles 12 to 135 (``make
test-bundles_1prb_outside``). Under a longer CFG_BTO the data REs of a late
bundle wait at the head of the input FIFO until the bundle is valid or times
out, and the REs that find the FIFO full are dropped with FIFO_OVF. Under the
reset value, 136 one-PRB bundles at 128 antennas lost 244 of the data
symbol's 1,632 REs in this way (``NKR_RUN_ARGS=+data_sym=1 make
test-bundles_1prb_full``, a128_l16_c1, seed 1). The block does not hang in
either case, and the next pilot symbol starts a generation of its own.

6.9 Superseded generations
--------------------------

A pilot supersedes the generation of the pilot before it when its first
bundle is allocated. The weight store keeps every slot of a superseded
generation while a data RE of that generation is queued. Each data RE that
enters the input FIFO with a generation (every data RE without NO_WEIGHTS)
adds one to the uplink hold of the generation, and its output leaving the
array takes it off again, which is after its weight load has retired. While
the hold is not empty, no slot of the generation is freed and the generation
stays in the store, so a queued RE always finds its own bundle. From the
supersession the hold lasts at most CFG_BTO cycles. After that, or once the
hold is empty, a slot of the generation is freed as soon as its bundle is
valid or invalid and it has no registered load and no downlink pin, as
before. Under legal input the hold never reaches CFG_BTO, because the next
pilot starts at least 4,432 cycles after the last pilot RE of the one before,
every bundle of that generation is valid or timed out within CFG_BTO +
NKR_WST_SLOTS + 4 cycles of its last pilot RE (section 6.7), and the queued
REs then drain at line rate. A queued RE that outlives the hold is output as
zeros with GEN_MISM.

The store has ``NKR_WST_SLOTS = NKR_BUNDLES + 8`` slots. A pilot that starts
while the previous generation holds its slots through queued data therefore
finds at least 8 free slots, and more as that generation's bundles are freed.
Its bundles are allocated in order as their first RE arrives, and a bundle
that finds no free slot is handled as follows.

* The bundle is invalid with NO_SLOT. It gets no estimates and no weights,
  and it is not retried within the pilot.
* NO_SLOT is set in ERR and raises ``irq`` when its IRQ_EN bit is set, and
  the bundle is counted once in BUNDLE_BAD.
* The data REs of the bundle are output as zeros with INVALID and counted in
  UL_RE_FLAG. On a tree the root outputs them in the same way when any chip
  found no slot for the bundle.
* No RE waits for the bundle and nothing hangs. The allocation is answered
  at once, and later bundles of the same pilot take the slots that the
  previous generation frees in the meantime, so which bundles past the first
  free slots fail depends on when the queued REs leave.
* Every other RE, the data REs of the previous generation included, is
  detected exactly. The next pilot finds every slot of the generation before
  it free again once its data have left, so its bundles are all valid.

Under legal input this case arises only on a tree whose downward line stalls
long enough that a chip's data REs still wait for the previous generation's
weights when the next pilot arrives.

7. Reset
========

The two resets are independent.

A core reset (``rst_n`` low) clears every core register, table, queue and tree
port, including the active and shadow configuration, the schedule table and
the pilot table contents' validity (the pilot table must be reloaded). While
it is low and until its synchronizer releases, ``ul_in_tready`` and the
outputs' valid signals are low. The APB transfers that meet a core reset end
as listed below, and a transfer answered with PSLVERR reads zero and has no
effect, before or after the release.

=======================================  ====================================
setup phase of the transfer              outcome
=======================================  ====================================
before the fall of ``rst_n``, not yet    PSLVERR, or served before the fall
answered
while ``rst_n`` is low, and ``rst_n``    PSLVERR
stays low three more ``pclk`` cycles
while ``rst_n`` is low in a shorter      PSLVERR, or served after the
reset, or after its rise and before      release (either is correct)
the release
in the cycle after the release or later  served normally
=======================================  ====================================

The first APB transfer and the first uplink beat in the cycle after the
release are served normally, the APB transfer within the bound of section
6.6. The bridge learns of a core reset only through ``pclk`` synchronizers,
which is why a reset of less than three ``pclk`` cycles can pass a transfer
by. The core keeps its side of the bridge down after every reset until the
``pclk`` side has seen it down, so no reset is missed, however short, and a
request from before the reset is never served after the release. The one
exception is a second reset that starts before the bridge has seen the core
up again, at most 3 ``pclk`` plus 3 ``clk`` cycles after the first release,
and spans no ``pclk`` edge. It may go unseen, and a transfer that waits for
the core is then served after it. ``dl_in_tready`` is also low during the reset, and it stays low
after the release until software sets the DL enable bit of ROLE, which the
reset clears (section 4.6). A downlink beat offered in the first cycle after
that write is accepted normally. The reset forgets the newest pilot generation, so downlink REs give
NO_WEIGHTS until a pilot completes, and it sets every calibration
coefficient to 1.0.

Every pilot table entry reads zero until it is written after the core reset.
A pilot RE whose entry has not been written since the reset makes its bundle
INVALID and sets PILOT_UNSET, so the data REs of that bundle are output as
zeros with INVALID. The table is not cleared, and it needs no time after the
reset before it can be accessed.

An APB reset alone (``presetn`` low) resets only the APB side of the bridge.
A transfer in flight at that moment completes in the core and its response is
dropped, so a write may or may not have taken effect. The core keeps running
and no core state changes.

8. Requests that meet
=====================

The outcome of requests that meet on one register, table or resource is
listed below.

======================================  ===================================
case                                    outcome
======================================  ===================================
shadow write in the commit cycle        the write lands in the shadow after
                                        the copy and is not committed
COMMIT write in the commit cycle        the new value arms a new commit,
                                        or gets CFG_LATE if it names the
                                        slot that starts in that cycle
ERR clear with an error in that cycle   the bit stays set
counter clear with an event in that     the counter reads one afterwards
cycle
counter read during an increment        returns the value before or after
                                        the increment (order free)
pilot table write during pilot traffic  a pilot RE reads its entry once
                                        and uses the old or the new value
                                        whole, with its written state, and
                                        every RE accepted after the write's
                                        PREADY uses the new value, one
                                        accepted NKR_PIL_DONE_LAT cycles or
                                        more before the write's setup phase
                                        uses the old, so software writes
                                        the table outside pilot symbols
schedule table write                    takes effect for symbols that start
                                        after the write completes
PWR_SYM read while a symbol ends        the latched set is the old or the
                                        new symbol's, never a mix
CAL write during downlink traffic       every beat that reaches the
                                        calibration stage after the write
                                        uses the new coefficient, beats in
                                        flight may use either, and I and
                                        Q of a sample are never mixed
two error sources in one cycle          both bits set
======================================  ===================================

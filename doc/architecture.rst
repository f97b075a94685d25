==============================
Nekkar-MIMO Architecture
==============================

1. Design
=========

Nekkar-MIMO is one node of a tree of identical chips. A chip owns
``NKR_ANTENNAS`` antennas (default 64) and detects or precodes up to
``NKR_LAYERS`` layers (default 16) over up to ``NKR_PRBS`` resource blocks
(default 273). The chip at the root of the tree inverts the summed Gram matrix
and returns the inverse to every chip, so each chip forms the weight columns of
its own antennas and only partial sums travel up the tree. This partitioning
follows *Scalable Massive MIMO: Distributed Processing* (thesis, chapter on the
tree architecture). A single chip is a root with no children.

The uplink data flow is shown below. Units are named without the ``nkr_``
prefix.

.. code-block:: text

    UL AXI-S in -> ing -+-> che -> wst (estimates, later weights in place)
                        |           |  ^            |
                        |         gram |            | weight loads
                        |           |  | wgen       v
                        | children -> gram merge -> inv (root) -> wgen -> mac
                        |                                                 |
                        +-- data REs (input FIFO) --------------------> mac
                                                                          |
                                         children -> post <---------------+
                                                      |
                                        UL AXI-S out (root), parent (non-root)

Two clocks are used. The core clock ``clk`` runs at 491.52 MHz (2.0345 ns) and
clocks every datapath, both AXI4-Stream directions and the three tree ports.
The APB clock ``pclk`` is asynchronous to it. Each domain has its own
active-low asynchronous reset, released through ``nkr_reset_sync``.

2. Frame and pilot structure
============================

The carrier has 273 PRBs (3,276 subcarriers) at 30 kHz, 20 slots a 10 ms frame
and 14 symbols a slot. One RE (``NKR_ANTENNAS/16`` beats) enters at most every
four cycles. A symbol delivers its active REs as one burst of at most 13,104
cycles, in increasing subcarrier order, and the input is idle for the rest of
the 17,536-cycle symbol period.

The active PRB range is cut into bundles of P PRBs (1, 2 or 4) from its first
PRB. A remainder shorter than P joins the last bundle, so 273 PRBs with P = 2
give 136 bundles and the last holds 3 PRBs. The bundle count is
``nb = max(1, floor(count / P))`` and must not exceed ``NKR_BUNDLES``.

Inside a bundle the subcarriers are cut into cover blocks of L = 2 or 4
consecutive subcarriers, counted from the bundle's first subcarrier. Block j
serves port group ``g = j mod G`` with ``G = ceil(K / L)``. Layer ``l = g*L + c``
sends ``p(k) * w_c(i)`` on the i-th subcarrier of the block, where
``w_c(i) = (-1)^popcount(c & i)`` is Walsh code c of length L and p(k) is the
pilot value of subcarrier k loaded by software. Every group must get at least
one block in every bundle, which holds when ``K <= 12 * min(P, count)``.

3. Arithmetic
=============

Every rule below is bit-exact. The reference model implements exactly these
steps. Rounding is round half up, ``rnd(x, s) = (x + 2^(s-1)) >> s`` with an
arithmetic shift, on I and Q separately. Saturation is symmetric,
``sat_W(x)`` clamps to ``[-(2^(W-1)-1), 2^(W-1)-1]``.

3.1 Gain alignment (ing)
------------------------

Every input component is aligned to the reference exponent ``gref``
(CFG_GAIN) with the antenna's gain exponent ``g`` from TUSER.

* ``g >= gref``: ``y = sat_16(y_raw << (g - gref))``
* ``g < gref``: ``y = sat_16(rnd(y_raw, gref - g))``

An antenna saturates in an RE when one of its components was clamped or its
raw component was -32768 or +32767. The RE then carries the IN_SAT flag and the
antenna's saturation counter counts the RE once. The power meter sums
``y_I^2 + y_Q^2`` of the aligned samples of every antenna and RE of a symbol in
48 bits and counts the samples.

3.2 Estimation (che)
--------------------

The pilot value ``p`` is Q1.14 I/Q and must have unit modulus. The despread
input of antenna a and subcarrier k is

``z = sat_19(rnd(conj(p) * y, 12))``

so z has two fraction bits below the input LSB. The exact despread sum of
layer ``l = g*L + c`` is ``S = sum over blocks of group g in the bundle of
sum_i w_c(i) * z(k_i)``, and the group's block count is ``n_g``. With the
constant table ``RECIP[n] = round(2^24 / n)`` for n = 1 to 84, the estimate is

``h = sat_18(rnd(S * RECIP[L*n_g], 26 - F))``

with F the estimate scale (1 to 6, set by the rule of the interface
datasheet, section 6.2), so h has F fraction bits below the input LSB. Layers at or above K are zero. A clamped estimate sets EST_SAT for the
bundle, and the bundle counts once in the EST_SAT counter however many of its
estimates were clamped.

The residual energy of the bundle, in units of ``(1/4 LSB)^2``, is

``R = sum_a sum_k |z|^2 - sum_a sum_(l<K) rnd(|S|^2 * RECIP[L*n_g], 24)``

and the degrees of freedom are ``dof = NKR_ANTENNAS * (N_sc - K)``, where N_sc
is the number of pilot subcarriers received in the bundle (zero if negative).
Both are summed up the tree. R is a signed ``NKR_RESID_W``-bit (54-bit)
integer. The largest bundle (seven PRBs, 84 subcarriers) with every despread
component at its 19-bit limit gives ``sum |z|^2`` below 2^51 on a 128-antenna
chip and below 2^53 over a tree of four such chips, so R never wraps on a chip
or up the tree. The root's noise variance in input LSB squared is
``R * 2^-4 / dof``, computed as the inverter's numerics document states, never
below the floor register and equal to it when dof is zero.

3.3 Gram (gram)
---------------

``G_ij = sum_a conj(h_ai) * h_aj`` for ``i <= j``, exact in 44 bits, over the
chip's antennas. Entries are numbered along the upper triangle row by row,
``n(i,j) = i*NKR_LAYERS - i*(i-1)/2 + (j - i)``. Children's sums are added
entry by entry modulo 2^44, which never wraps at legal sizes.

3.4 Inverse (inv)
-----------------

The root inverts ``G + s*I`` with ``s = 2^(2F) * sigma^2`` for MMSE and
``s = 0`` for ZF, and hands every chip the following per bundle. The internal
algorithm, its widths and its rounding are given in the numerics document
(doc/numerics.rst), which the reference model follows.

=========  ==========  ==================================================
field      width       meaning
=========  ==========  ==================================================
mu_lj      20-bit I/Q  mantissa of D, full matrix, row l column j
c_j        5           left shift of estimate column j before the array
gsh_l      7           right shift of row l in weight generation
wsh_l      6           right shift of row l in detection
beta_l     24          DL normalization of layer l (scale format)
bias_l     24          MMSE bias reciprocal 1/mu_l (scale format)
sinr_l     16          SINR of layer l (UF16, bias 15)
noise      16          sigma^2 in input LSB squared (UF16, bias 0)
=========  ==========  ==================================================

D_lj equals ``mu_lj * 2^(r_l + c_j)`` for a row exponent r_l that the root
folds into gsh_l, so only the shifts travel. The weight of layer l for antenna
a is ``W_la = a_la * 2^-(wsh_l + 18)`` symbol per input LSB.

3.5 Weight generation (wgen on the array)
-----------------------------------------

For antenna a the array takes ``u_j = sat_18(conj(h_aj) << c_j)`` on lane j,
holds the 20-bit ``mu_lj`` as the weight of row l and lane j, and forms the exact sum
``t_l = sum_j mu_lj * u_j``. The weight written back in place is

``a_la = sat_18(rnd(t_l, gsh_l))``

A clamped weight sets WEIGHT_SAT for the bundle and counts.

3.6 Detection (mac)
-------------------

For beat b (antennas 16b to 16b+15) the exact lane sum of layer l is
``s_lb = sum_i a_l,16b+i * y_16b+i``. It is rounded to the partial scale and
wrapped, ``P_lb = rnd(s_lb, wsh_l) mod 2^24``, and the beats of the chip and
the partials of all chips are added modulo 2^24. The result P_l represents
``x_l = P_l * 2^-18`` symbols. Because every rounding depends on one beat
alone, a chip built for 128 antennas gives exactly what two 64-antenna chips
give.

3.7 Output (post)
-----------------

With ``bias_l = m * 2^-e`` (m unsigned 18-bit, ZF uses m = 2^17, e = 17) the
unbiased product is ``q_l = P_l * m``. For layers below K let ``n_l`` be the
bit length of ``|q_l|`` (0 for zero) and ``E_l = max(0, n_l - e_l - 18)``. The
block exponent is ``E = min(15, max_l E_l)`` and the output is

``o_l = sat_16(rnd(q_l, E + 3 + e_l))``

so that ``x_l / mu_l = o_l * 2^(E - 15)``. Layers at or above K are zero. A
clamp sets OUT_SAT on the RE. An RE without weights of its own generation is
output as zeros with E = 0 and its flag.

3.8 Precoding (dl and mac)
--------------------------

A downlink RE is precoded with the weights, the layer count K and the bundle
layout (P, first PRB, PRB count) stored with the generation that its symbol is
bound to (section 6). Its PRB is ``floor(k / 12)`` for subcarrier k. An RE
whose PRB lies outside the generation's active range is output as zeros with
FRAMING. Otherwise its bundle is ``min(floor((PRB - first) / P), nb - 1)``
with ``nb = max(1, floor(count / P))``.

With ``beta_l = m_l * 2^-e_l`` from the bundle's metadata (m_l the 18-bit
mantissa, e_l the 6-bit exponent of the scale format), the layer symbol x_l
of the input is normalized to

``v_l = sat_18(rnd(x_l * m_l, max(0, e_l - 16)))``

for layers below K, and ``v_l = 0`` above, so v_l holds ``x_l * beta_l`` with
16 fraction bits. The exponent is limited at 16 without a left shift, because
any nonzero x_l saturates v_l when ``e_l < 16``. For the antenna a of beat b
(antennas 16b to 16b + 15) the array forms the exact sum

``s_a = sum_l a_la * v_l``

with the same weights a_la as detection and no conjugate. With the
calibration coefficient c_a (CAL register, Q1.14 I and Q) the output sample is

``o_a = sat_16(rnd(c_a * s_a, 30))``

taken from the exact complex product, so ``o_a = c_a * sum_l beta_l * a_la *
x_l`` in input units. beta_l gives the weight row of layer l unit norm over the
antennas of the whole tree (numerics document), so every layer is sent with
the power of its symbols, apart from the calibration magnitudes. Every
rounding depends on one RE and one antenna alone and beta_l comes from the
root, so a chip built for 128 antennas gives exactly what two 64-antenna chips
give.

A clamp of o_a sets SAT on its beat, and the RE counts once in DL_SAT a of
that antenna. A clamp of any v_l sets SAT on every beat of the RE and counts
in no per-antenna register, because it concerns all antennas. It is not
reported for an RE that is output as zeros. The DL_SAT counter and error take
every beat with SAT.

The inter-layer leakage of the requirements is defined on the output samples
through a reciprocal channel. User l receives ``r_l = sum_a g_al * o_a``, where
``g_al = h_al * e_a`` is the bundle's channel estimate h (the channel the
weights were computed from) times a calibration error e_a that the CAL table
undoes (``c_a = 1/e_a``). The reference is the double-precision precoder of the
same mode (ZF or MMSE) with exact calibration and unit-norm rows, each layer
scaled to the design's own gain of that layer, so that the rounding of beta_l
is not leakage. With T' the layer matrix of the reference through g, the
leakage of layer l over the REs of one bundle in one symbol is

``L_l = sum |r_l - sum_m T'_lm * x_m|^2 / sum |T_ll * x_l|^2``

with T the layer matrix of the design. For ZF T' is diagonal, so L_l holds all
the power of the other layers. For MMSE it leaves out the regularization's own
cross terms, which belong to the algorithm. The requirement's figure is the
worst L_l over layers and bundle runs, and its limit is -40 dB.

4. Units and interfaces
=======================

Each unit is one directory of ``rtl/`` with modules of at most about 600 lines
of logic. Every interface below runs on ``clk``. A pulse is one cycle long.
``[W]`` gives a width, names in capitals are from ``nkr_defs.vh`` and
``nkr_build.vh``.

4.1 Configuration and status (seq to every unit)
------------------------------------------------

seq drives the active configuration. It changes only in the cycle after
``ing_slot_start`` when a commit is taken, and is otherwise constant.

=======================  ==============  ====================================
signal                   width           meaning
=======================  ==============  ====================================
cfg_snap                 NKR_SNAP_W      K, L, P, F, zf, PRB range, config id
cfg_gain_ref             4               reference gain exponent
cfg_noise_floor          16              UF16, bias 0
cfg_zf_thresh            16              Q0.16 of the normalized pivot
cfg_mmse_thresh          16              Q8.8 multiple of normalized sigma^2
cfg_bundle_timeout       16              cycles from a bundle's last pilot RE
cfg_child_timeout        16              cycles
cfg_merge_timeout        16              cycles
cfg_root                 1
cfg_parent_en            1
cfg_child_en             2
cfg_ul_en, cfg_dl_en     1 each
=======================  ==============  ====================================

Every unit reports errors as ``<unit>_err[NKR_ERR_W]`` pulses (bit positions
NKR_ERR_*) and events as ``<unit>_cnt[NKR_CNT_W]`` pulses (NKR_CNT_*). The top
level ORs them into seq. Each counter has exactly one source unit.

4.2 ing
-------

Inputs: UL AXI-S (``ul_in_*``), the configuration, and the schedule table
``seq_sched_table[560]``, which holds the seq table flops directly. Slot s,
symbol y is at bits [2(14s+y)+1:2(14s+y)]. ing looks up the class of a symbol
from the slot and symbol of its registered input tag in the same cycle, and
takes NKR_CLASS_NONE when either is outside the table. The lookup is placed
in ing so that seq has no path from an input port to an output port. A table
write changes the bus in the cycle after the write, so it applies to symbols
whose first beat is looked up after that cycle.

``ing_slot_start`` pulses with ``ing_slot_sfn[10]`` and ``ing_slot_slot[5]``
when the first beat of a new (sfn, slot) is accepted. ing applies the active
configuration that seq presents in the following cycle to that beat and all
later ones.

Pilot beats to che, one beat a cycle at most, no backpressure:

========================  =====================  ===========================
signal                    width                  meaning
========================  =====================  ===========================
ing_pil_valid             1
ing_pil_data              512                    aligned samples, lane i at
                                                 [32i+31:32i] as {Q, I}
ing_pil_beat              NKR_BEAT_IDX_W         beat within the RE
ing_pil_last              1                      last beat of the RE
ing_pil_tag               NKR_TAG_W              sc, sfn, slot, symbol
ing_pil_bundle            8                      bundle index
ing_pil_bundle_first      1                      RE is the bundle's first sc
ing_pil_bundle_last       1                      RE is the bundle's last sc
ing_pil_snap              NKR_SNAP_W             configuration of the RE
ing_pil_flags             16                     NKR_FL_* of the RE
ing_sym_start             1                      first beat of any symbol
========================  =====================  ===========================

A bundle that is open when a different bundle's first RE or a new symbol
arrives was truncated, and che closes it invalid.

Data REs to mac through the input FIFO, with backpressure on the FIFO output:
``ing_dat_valid``, ``mac_dat_ready``, ``ing_dat_data[512]``,
``ing_dat_beat``, ``ing_dat_last``, ``ing_dat_tag``, ``ing_dat_bundle[8]``,
``ing_dat_gen[NKR_GEN_W]`` (the latest pilot of the same slot that started
before this symbol) and ``ing_dat_flags[16]`` (NO_WEIGHTS when there is no such
pilot, FRAMING, IN_SAT, RANGE). A malformed RE is still passed on as exactly
one RE of ``NKR_BEATS`` beats with FRAMING set. A FIFO overflow drops the RE,
raises FIFO_OVF and counts.

Status: ``ing_sat_inc[NKR_ANTENNAS]`` pulses once an RE for each saturated
antenna. ``ing_pwr_valid`` pulses at the first beat after a symbol with
``ing_pwr_tag[19]``, ``ing_pwr_sum[48]`` and ``ing_pwr_count[32]`` of the
symbol that ended.

4.3 che
-------

che takes the pilot beats and owns the pilot table (4,096 x 32, nkr_ram_sp).
Table access from seq uses ``seq_pil_req``, ``seq_pil_we``,
``seq_pil_addr[12]``, ``seq_pil_wdata[32]`` and answers ``che_pil_ack`` with
``che_pil_rdata[32]``. A pilot RE's lookup wins a collision and the table
access is served in a later free cycle.

At a bundle's first RE che asks the weight store for a slot with
``che_alloc_valid``, ``che_alloc_gen``, ``che_alloc_bundle``,
``che_alloc_snap`` and ``che_alloc_first`` (first bundle of a new generation).
The store answers exactly two cycles later with ``wst_alloc_done``,
``wst_alloc_ok`` and ``wst_alloc_slot[NKR_WST_SLOT_W]``.

che writes the estimate rows four at a time, ``che_wr_valid``,
``che_wr_slot``, ``che_wr_quad[NKR_QUAD_IDX_W]`` and
``che_wr_data[NKR_QUAD_W]``, with row ``4q+r`` at ``[r*NKR_ROW_W +:
NKR_ROW_W]`` and word l of a row at ``[36l+35:36l]`` as {Q, I}. The store
always accepts che.

After the last quad, ``che_done_valid`` pulses with ``che_done_slot``,
``che_done_gen``, ``che_done_bundle``, ``che_done_snap``,
``che_done_resid[NKR_RESID_W]``, ``che_done_dof[16]`` and ``che_done_flags[16]``
(NKR_BF_*). gram and wst both take it.

4.4 wst
-------

Reads of all clients are request and grant: a client holds ``<c>_rd_req``
with slot and quad until ``wst_<c>_rd_gnt``, and the data arrive on
``wst_rd_data[NKR_QUAD_W]`` exactly NKR_WST_RD_LAT cycles after the grant with
``wst_<c>_rd_valid``. Clients are gram (estimate quads), wgen (estimate quads
and weight writes ``wgen_wr_*`` with ``wst_wgen_wr_gnt``), and the load ports
ld0 (uplink) and ld1 (downlink). che is never refused and wins every cycle it
writes.

``gram_taken_valid`` with a slot tells the store the Gram has been read.
``wgen_find_valid`` with a generation and bundle returns the slot two cycles
later on ``wst_find_done``, ``wst_find_ok`` and ``wst_find_slot``.
``wgen_meta_valid`` with a slot, ``wgen_meta_data[NKR_META_W]`` and
``wgen_meta_state_valid`` completes a bundle as valid or invalid.

A load port asks with ``ld<n>_req``, ``ld<n>_gen`` and ``ld<n>_bundle``. The
store answers two cycles later with ``wst_ld<n>_done``,
``wst_ld<n>_status[2]`` (NKR_LD_*), ``wst_ld<n>_slot`` and
``wst_ld<n>_meta[NKR_META_W]``. With NKR_LD_OK the port is a registered reader
of the slot until it pulses ``ld<n>_retire``. The downlink pin ports
``dl_pin_*`` are described in section 5. ing pulses ``ing_hold_add`` with
``ing_hold_gen`` for every data RE that enters its input FIFO with a
generation, and ``nkr_top`` drives ``mac_hold_sub`` with ``mac_hold_gen``
from every such RE that leaves the array (``mac_re_valid``,
``mac_re_gen``).

4.5 gram
--------

gram reads each estimated bundle from the store, accumulates
``NKR_ENTRIES`` complex MACs one antenna row a cycle and merges the children's
Gram streams. At the root it hands the bundle to inv, otherwise to the upward
Gram channel. Both use the Gram beat stream: ``<src>_valid``,
``<dst>_ready``, ``<src>_data[256]``, ``<src>_last``. The first beat is the
tag beat (NKR_BT_*: generation, bundle, snapshot, bundle flags, residual
energy, degrees of freedom), followed by ``NKR_GB_BEATS`` body beats of five
44-bit scalars each. The children's streams (``lnk_c0_gram_*``,
``lnk_c1_gram_*``) have the same format. The local stream to inv is
``gram_inv_*`` and to the parent ``gram_up_*``.

The merge buffer holds four bundles, one entry for each generation and
bundle. The local sum and each enabled child's frame join the entry of their
bundle or open a free one. The entry opens with what is left of its first
source's ``cfg_child_timeout`` since the bundle's first arrival, and a later
source lowers the timer to its own figure if that is lower. Each child's
waiting tag has its own figure, which runs down only in cycles in which every
entry is held and the oldest one waits for a source that is not on its way.
A local bundle's time starts at its arrival from che, or when gram's reader
would have been free had no entry been held, whichever is later, on a queue
clock that stops only while the head of the queue waits for the output, so
the time behind gram's own reads is not charged. Entries leave oldest first. An entry starts to leave as
soon as the local sum is in and the tag beat of every enabled child has
arrived, and it then sends each body beat once every included child has
written that beat, so a middle chip passes a child's Gram upward at the pace
it arrives instead of after its last beat. The last two body beats wait until
every included child's frame has ended with the right length. When the timer
runs out before every tag is in, the entry leaves with the local sum and the
children whose frames are complete. A local sum whose rows are already being
read is always waited for. A child whose configuration id differs from the
entry's is left out with CFG_MISM. A bundle that leaves without every enabled
child carries INCOMPLETE up the tree and raises CHILD_TO.

An included child whose frame ends short or long, or that is still sending
when the entry's timer runs out, cuts the frame being sent. Its next beat
carries last, so the frame is shorter than a Gram frame and the parent's gram
(or inv at the root) drops it as a bad frame. The cut raises CHILD_TO, and
the parent's own timer then closes the bundle INCOMPLETE, or inv marks it
invalid. A child's frame is cut in this way by a line outage longer than
CFG_CTO between two link frames of one Gram packet, which needs eight or more
layers (a packet of 16 beats or more), or by a session flush of the child port
while gram reads the packet. At four layers a Gram packet is one link frame,
so a line fault gives a replay or a child timeout and never a cut packet. A
frame whose bundle is not newer than the last one sent is stale and is
dropped, raising and counting STALE. The included sums are added modulo
2^44.

After a core reset the merge drops every child tag as stale until a bundle
has come from che, and it keeps that bundle's generation. Until the first
merged bundle is sent, a child tag of an older generation is dropped as stale
in the same way. Without this a child's Gram of the slot before a reset would
open an entry that no local sum joins, and that entry would hold the in-order
output until its timer ran out, past the bundle timeout of the next slot. After the first
bundle is sent, the last one sent decides alone, so the frame number's wrap
never meets the kept generation.

4.6 inv
-------

inv takes the Gram beat stream and produces the inverse beat stream
``inv_wgen_*`` in the same handshake: the tag beat (generation, bundle,
snapshot, bundle flags, noise), ``NKR_IB_FIELD_BEATS`` beats of row fields
(NKR_IR_*, three rows a beat) and then the rows of mu, ``NKR_IB_ROW_BEATS``
beats a row of six 40-bit words each. The numerics study widened mu from the
planned 18 bits to 20, because 18 bits missed the accuracy target at a 30 dB
condition number (numerics document, section 3.4). A bundle with INVALID or INCOMPLETE set
produces the tag beat with INVALID set and zero body beats. The same stream
goes down the tree (section 4.10).

4.7 wgen and mac
----------------

wgen takes the inverse stream, finds the bundle's slot, loads mu into the
array, streams the estimate rows through it and writes the weights back in
place, then writes the slot's metadata and marks it valid. It also loads the
weights of each data RE's bundle through load port ld0 into the array's
shadow weight registers ahead of the RE, and the weights of each downlink run
through load port ld1. Both loaders write the sets through one quad port,
because the store returns at most one read a cycle. wgen registers the
store's read data and metadata before this port, so the quads reach a set one
cycle after the store returns them. The load's done still leaves one cycle
after the last quad arrives, and the set turns READY at the edge that writes
that quad, which is early enough because the array reads a set only in the
cycle after an issue. The metadata of a downlink load goes to dl on
``wgen_dl_meta`` and not into the set.

wgen counts the body beats of every inverse frame. A frame whose last beat
comes early, or whose expected final beat lacks last, marks its context cut.
The bundle still runs through the find, the rows and the metadata write,
with the missing mu rows taken from whatever the staging RAM holds, because
the later stages may already be working on it. Its weight quads are dropped
instead of written, so the slot keeps its estimates, and the metadata write
marks the slot invalid with zero layer fields. Beats after the expected end
of a long frame are skipped up to its last beat.

mac takes the data REs from ing and hands one result per RE to post:
``mac_re_valid``, ``mac_re_part[48*NKR_LAYERS]`` (P_l as {Q, I} 24-bit),
``mac_re_tag``, ``mac_re_gen``, ``mac_re_bundle``, ``mac_re_flags[16]`` and
``mac_re_meta[NKR_META_W]``. There is no backpressure on this interface.

mac takes precoding beats from dl into two beat registers and returns the
lane sums s_a five cycles after a beat leaves them for the array, in order
and without backpressure:
``mac_dl_valid``, ``mac_dl_beat``, ``mac_dl_user[48]`` (passed through) and
``mac_dl_sum`` (lane i at ``[82i+81:82i]`` as {Q, I}, 41 bits each).

4.7.1 dl
--------

dl takes the layer symbols from the DL input at the root, or from the
downlink layer channel of the tree port (``lnk_up_dl_*``) elsewhere, binds each
symbol to a generation, loads the weights of each bundle run into the array
through mac, normalizes the layer symbols, issues one beat per 16 antennas and
calibrates, rounds and clamps the lane sums into the DL output. At the root it
also sends every RE down the tree on ``dl_dn_*``. A layer frame is three
256-bit beats, the last one marked: a header beat (tag at [30:0], generation
at [49:31], generation valid at [50], last RE of the symbol at [51]) and then
layers 0 to 7 and layers 8 to 15 of the RE. A frame whose last beat is not
its third is dropped whole with FRAMING. The link ends a packet cut by a
session flush with its last flag, so the next frame is assembled from its own
first beat.

The root takes the newest completed pilot generation from ing's pilot beats: a
generation is complete when the last beat of its last bundle's last RE has
passed (``ing_pil_bundle_last`` on bundle nb - 1 of the pilot's snapshot).

The ports of dl towards the store and the array are listed below.

=======================  ==================  ======  =================================
signal                   width               driver  meaning
=======================  ==================  ======  =================================
dl_pin_bind_valid        1                   dl      bind a context, pulse
dl_pin_bind_ctx          1                   dl
dl_pin_bind_gen          NKR_GEN_W           dl
wst_pin_bind_done        1                   wst     two cycles after the bind
wst_pin_bind_ok          1                   wst     generation live
wst_pin_bind_snap        NKR_SNAP_W          wst     snapshot of the generation
dl_pin_unpin_valid       1                   dl      a bundle's last RE has issued
dl_pin_unpin_ctx         1                   dl
dl_pin_unpin_bundle      NKR_BUNDLE_W        dl
dl_pin_release_valid     1                   dl      the symbol's last RE has issued
dl_pin_release_ctx       1                   dl
dl_mac_ld_valid          1                   dl      load a bundle into a free set
mac_dl_ld_ready          1                   mac
dl_mac_ld_gen            NKR_GEN_W           dl
dl_mac_ld_bundle         NKR_BUNDLE_W        dl
mac_dl_ld_set            1                   mac     set given with the handshake
mac_dl_ld_done           1                   mac     load finished
mac_dl_ld_status         NKR_LD_W            mac     NKR_LD_* of the load
wgen_dl_meta             NKR_META_W          wgen    metadata of the last OK load
mac_dl_lost              1                   mac     a set is taken back
mac_dl_lost_set          1                   mac     that set, with mac_dl_lost
dl_mac_free              1                   dl      a run has left its set
dl_mac_free_set          1                   dl      that set, with dl_mac_free
dl_mac_valid             1                   dl      precoding beat
mac_dl_ready             1                   mac     a beat register is free, from a register
dl_mac_beat              NKR_BEAT_IDX_W      dl
dl_mac_set               1                   dl
dl_mac_zero              1                   dl      beat without weights
dl_mac_sym               16 x 36             dl      v_l of layer l on lane l
dl_mac_user              48                  dl      tag and flags, as DL TUSER
=======================  ==================  ======  =================================

mac registers a downlink load and forwards it to wgen on ``mac_wgen_dl_*``
(valid, ready, gen, bundle, set) in the next cycle, and takes its end on
``wgen_mac_dl_done``, ``wgen_mac_dl_set`` and ``wgen_mac_dl_status``, which
have the meaning of the uplink load ports. ``mac_dl_ld_ready`` does not
depend on ``wgen_mac_dl_ready``. The register is never full when mac takes a
load, because only one downlink load is in flight at a time.

``mac_dl_ready`` is a register that is high while one of the two beat
registers is free and no detection beat went to the array in the previous
cycle, so it depends neither on the beat's set nor on the weight-generation
rows, and beats seldom wait behind detection. dl offers a beat only with ``dl_mac_zero`` or for a
run whose load has finished, and mac keeps a downlink set until no waiting
beat uses it. A waiting beat goes to the array when detection and the
weight rows leave a cycle, as before, and with one RE in four cycles the
registers pass one beat a cycle.

A set leaves the downlink in two ways, listed below.

=========================  ==================================================
cause                      sequence
=========================  ==================================================
dl frees it                ``dl_mac_free`` marks the set dropped, and it turns
                           FREE once no waiting beat uses it
uplink load needs it       mac raises ``mac_dl_lost`` for the set and marks it
                           dropped. dl offers no beat for the set from the
                           next cycle. A beat that dl offered in the cycle of
                           the notice is still taken, so the set turns FREE
                           at the earliest one cycle after the notice, once
                           no waiting beat uses it. Its waiting beats go
                           ahead of detection (two cycles at most), and the
                           uplink load then takes the FREE set
=========================  ==================================================

An uplink load is asked for only into a FREE set.

seq reaches the calibration table through ``seq_cal_req``, ``seq_cal_we``,
``seq_cal_addr`` and ``seq_cal_wdata``, held until ``dl_cal_ack``. A read
returns the entry on ``dl_cal_rdata`` with the acknowledge, and a write
returns zero there.

4.8 post and seq
----------------

post merges the children's partials (``lnk_c<n>_det_*``), forwards the sum to
the parent off the root (``post_up_*``), and at the root drives the UL AXI-S
output. seq holds the registers, tables, counters and the APB bridge. Besides
the ORed unit pulses it takes ``ing_sat_inc`` and ``dl_sat_inc`` for the
per-antenna SAT and DL_SAT counters and ``lnk_stale_epoch`` for STALE_EPOCH.
The stale-epoch counter has no unit pulse, so seq counts it itself.

post keeps each local result in a 256-RE alignment buffer until the
children's partials of the same RE are in. An entry holds the partials, the
tag, the flags, the arrival time and a 5-bit side index. The fields that the
root needs after the merge (K, the PRB range, the bias and SINR of every
layer and the noise) are the same for every RE of a mac run, so they are kept
once per run in a side table of 32 entries. A new entry is written when an RE
brings fields that differ from those of the previous RE, and entries are
freed in order as the merged REs read them. A bundle spans at least 12 REs,
so the alignment buffer and the merge stages hold at most 23 bundles. The
remaining entries cover the short runs at the edges of a symbol and of the
PRB range.

The merge takes the head of the alignment buffer when each enabled child's
head holds the same tag (frame, slot, symbol and subcarrier) or that child is
known to be missing. A child head with an older tag is dropped as stale
(STALE, counted). A child head with a newer tag shows that the child never
sends this RE, so the RE is incomplete at once. Once the local head has waited
``cfg_merge_timeout`` cycles, a child with nothing queued is missing. The head
is also treated as late when the alignment buffer holds 248 REs or 28 side
entries are in use, so neither overflows while the merge keeps pace. An RE
that still finds either full is dropped with UL_OVF. An incomplete RE leaves
with zero partials, its own flags and MERGE_TO. The partials are added modulo
2^24 per component. A child's NO_WEIGHTS, INVALID and GEN_MISM are replaced by
INVALID when the local RE has none of them and dropped when it has one, so
that a child that missed a pilot does not add NO_WEIGHTS to the root's
INVALID. A child frame cut short by the link (section 4.10) ends with last,
and the unpacker keeps its whole REs and drops the open one. The REs the frame
no longer brings are incomplete as soon as the next frame's REs reach the
head, or at the merge timeout. Off the root the merged RE goes to
``post_up_*`` when the parent port is enabled and is discarded otherwise.

4.9 Interface rules settled in design
-------------------------------------

The rules below complete the interfaces above and are checked by the unit
tests and bound checkers.

ing and che:

* ``ing_slot_start`` pulses two cycles after the beat is accepted, and ing
  applies the configuration from the following cycle on.
* ``ing_pil_flags`` is complete only on the last beat of an RE.
* A short RE is completed with zero beats right after its TLAST, and a long RE
  ends at beat ``NKR_BEATS - 1`` with its further beats discarded up to the
  next TLAST. Both carry FRAMING. An RE that starts while padding is still
  being inserted (only possible above the legal rate) is dropped and counted
  as FRAMING.
* Data REs reach mac only when complete, each with the configuration snapshot
  of its slot (``ing_dat_snap``), which mac passes to post as
  ``mac_re_snap``.
* che opens a bundle only at its first subcarrier. A FRAMING RE, or a bundle
  cut short by another bundle or a new symbol, closes the bundle INVALID with
  zero residual energy and degrees of freedom, and no rows are written.
* che keeps a written bit for every pilot table entry. The core reset clears
  the bits and a table write sets one. A lookup of an entry whose bit is clear
  reads zero and closes the bundle INVALID with PILOT_UNSET, and a table read
  of such an entry returns zero. The table itself is never cleared, so a table
  access after a reset waits only for pilot lookups.

Weight store:

* The store starts a new generation whenever ``che_alloc_gen`` differs from
  the newest generation, so ``che_alloc_first`` is informative only. A second
  allocation of a bundle within one generation is refused with NO_SLOT. che
  sends ``che_done`` for every allocation answered OK and holds the slot until
  then.
* The single port serves che first, then load port ld0, then a rotation of
  load port ld1, wgen writes, wgen reads and gram reads.
* ``ld<n>_retire`` retires the port's oldest registration. A port holds up to
  four registrations and gets WAIT when they are full. A bundle that its
  generation never allocated answers INVALID at once. Loads of a generation
  come only from symbols after its pilot symbol, and che allocates only
  during the pilot symbol, so such a bundle can no longer be allocated. The
  answer stays INVALID after the generation is superseded, for as long as
  the store holds the generation. A load answers MISMATCH only when the store
  no longer holds the generation or has freed the bundle's slot.
* A find answered OK holds the slot until wgen's metadata write, which ends
  every find. The write makes the slot valid only after ``gram_taken``.
* The bundle timeout counts from the last beat of the bundle's last pilot RE
  at ``ul_in``. ``che_done`` follows that beat after the fixed latency
  ``NKR_PIL_DONE_LAT`` of ing and che, so the store stamps the slot with the
  time of ``che_done`` less that latency. The latency is fixed because che's
  finalizer is idle whenever a bundle closes at a legal input rate, which the
  che checker asserts. The store checks one slot a cycle for expiry, so a
  timeout takes effect up to ``NKR_WST_SLOTS + 4`` cycles late.
* The downlink pin ports are ``dl_pin_bind_*`` (context, generation, answered
  two cycles later), ``dl_pin_unpin_*`` (context, bundle) and
  ``dl_pin_release_*`` (context). A bundle is loaded before it is unpinned.
* dl applies ``cfg_root``, ``cfg_dl_en`` and ``cfg_child_en`` from the
  following cycle on, because it registers them before its ready outputs.

Array and weight generation:

* mac holds up to 16 complete REs in a look-ahead buffer and groups
  consecutive REs of one generation and bundle into a run. Each run asks wgen
  for one weight load into the free one of the two weight sets, so the first
  load of a burst waits in the buffer and later loads are early.
* mu for weight generation sits in its own holding set of flops, so weight
  generation and detection interleave without touching the weight sets. A
  bundle costs 16 + 64 array cycles of weight generation at 64 antennas.
* The column of a row leaves the array seven cycles after the row is taken,
  in order. ``wgen_mac_ld_done`` comes in the cycle in which the last quad
  of a load is on ``wgen_mac_quad_*``, so the set turns READY at the edge
  that writes that quad. It never carries WAIT.
* mac maps the bundle flags EST_SAT, ILL_COND, NEAR_SING and WEIGHT_SAT to the
  RE flags.

The ports between mac and wgen are listed below.

=======================  ==================  ======
signal                   width               driver
=======================  ==================  ======
mac_wgen_ld_valid        1                   mac
wgen_mac_ld_ready        1                   wgen
mac_wgen_ld_gen          NKR_GEN_W           mac
mac_wgen_ld_bundle       NKR_BUNDLE_W        mac
mac_wgen_ld_set          1                   mac
wgen_mac_quad_valid      1                   wgen
wgen_mac_quad_set        1                   wgen
wgen_mac_quad_idx        NKR_QUAD_IDX_W      wgen
wgen_mac_quad_data       NKR_QUAD_W          wgen
wgen_mac_meta_valid      1                   wgen
wgen_mac_meta_set        1                   wgen
wgen_mac_meta_data       NKR_META_W          wgen
wgen_mac_ld_done         1                   wgen
wgen_mac_ld_set          1                   wgen
wgen_mac_ld_status       NKR_LD_W            wgen
wgen_mac_mu_valid        1                   wgen
wgen_mac_mu_row          log2(NKR_LAYERS)    wgen
wgen_mac_mu_data         16 x 40             wgen
wgen_mac_mu_gsh          NKR_IR_GSH_W        wgen
wgen_mac_row_valid       1                   wgen
mac_wgen_row_ready       1                   mac
wgen_mac_row_data        16 x 36             wgen
mac_wgen_col_valid       1                   mac
mac_wgen_col_data        NKR_ROW_W           mac
mac_wgen_col_sat         NKR_LAYERS          mac
=======================  ==================  ======

4.10 link and the downward forks
--------------------------------

The tree port unit ``nkr_link`` (tree port document, section 12) joins the
client streams to the three tree ports. gram sends on ``gram_up_*`` and takes
``lnk_c<n>_gram_*``, post sends on ``post_up_*`` and takes
``lnk_c<n>_det_*``, and dl sends on ``dl_dn_*`` and takes ``lnk_up_dl_*``.
Its error and counter pulses are ORed into seq with those of the other units,
and ``lnk_link_up`` drives the link bits of STATUS. seq takes
``lnk_stale_epoch`` for the STALE_EPOCH error and counter and does not read
``lnk_state``.

The two downward streams are forked in ``nkr_top``. The source of the inverse
stream is inv at the root and the parent's inverse channel (``lnk_up_inv_*``)
on every other chip. Each beat goes to wgen and, while a child port is
enabled, to the link's downward input ``inv_dn_*`` in the same cycle. The
valid of each consumer is qualified by the ready of the other, and the
source's ready is the AND of both, so a middle chip forwards exactly the
frames that it uses itself. wgen takes the parent's stream as it takes inv's,
because D, the exponents, beta, 1/mu and the noise in it are the root's. The
layer frames are forked in the same way. At the root dl's ``dl_dn_*`` goes to
the link alone, and on every other chip the parent's ``lnk_up_dl_*`` goes to
dl and to the children.

A packet that a link session flush cuts, or that a parent abandons at a
lost child port, reaches the client ending with last on its final delivered
beat (tree port document, section 12.2), so it is never joined to the next
packet. gram drops the short frame, post keeps its whole REs, wgen marks
the bundle invalid (section 4.7) and dl drops the short RE with FRAMING
(section 4.7.1). A child port whose partner is down skips both downward streams, so a
lost child never holds the inverse stream of its parent or the parent's own
weight generation.

5. Weight store and bundle life cycle
=====================================

The estimate store is the weight store. A bundle's slot first receives the
18-bit estimates and later the weights, because the weight column of antenna a
depends only on the estimate row of the same antenna, so wgen overwrites each
row in place.

Physical slots are allocated from a free set, and each live generation keeps
its own bundle-to-slot map. A generation is keyed by the system frame number,
slot and symbol of its pilot. Up to ``NKR_WST_GENS`` generations are live. The
store has ``NKR_WST_SLOTS = NKR_BUNDLES + 8`` slots.

A slot is in one of the states empty, estimating, estimated, waiting for D,
valid or invalid. A generation is superseded when the first bundle of a newer
generation is allocated. A slot of a superseded generation returns to the free
set once its bundle is valid or invalid and it has no registered reader and no
downlink pin. The bundle itself holds the slot while it is in progress,
because between gram's take and wgen's lookup no client holds it.

A downlink symbol is bound to the newest generation whose pilot has
completed, and pins every bundle of that generation that it has yet to load,
until it loads it or ends. che never waits: if the free set is empty, the
bundle is marked invalid with NO_SLOT.

An uplink data RE uses the generation of the latest pilot of its own slot that
started before its symbol. If that generation is valid for the RE's bundle the
RE is detected. If it is still in progress the RE waits in the input FIFO and
the bundle timeout bounds the wait. If there is none, or its pilot symbol
never opened the RE's bundle (INVALID), or the bundle is invalid, or the store
no longer holds it, the RE is output as zeros with its flag.

The hold of a bundle in progress cannot outlast the bundle. An estimating slot
is held by che until che_done in any case, and the two states that follow
(estimated and waiting for D) are exactly the ones that the timeout scan
covers, so a bundle whose inverse never comes, after a lost Gram frame or a
reset of a child or of the root, turns invalid within
``CFG_BTO + NKR_WST_SLOTS + 4`` cycles of its last pilot RE and is then freed. A
generation is released only once it holds no slot, and a core reset clears the
whole store.

Queued uplink data hold their generation. Each context counts the data REs
of its generation between the input FIFO and the array output, and while the
count is not zero none of its slots is freed and the context is not
released. The count is kept per RE rather than per symbol, because the store
sees neither symbol boundaries nor the last RE of a symbol, and the array
output comes after the RE's weight load has retired. Once the generation is
superseded the hold ends after CFG_BTO cycles in any case, so a count that
does not return to zero never keeps slots longer. A
pilot that comes while the previous generation still holds its slots gets
the spare slots first and NO_SLOT for bundles that find none (interface
datasheet, section 6.9).

6. Array sharing
================

The mac array serves uplink detection first, weight generation second and
downlink precoding last, one beat or one estimate row a cycle. Uplink
detection uses the whole array at line rate during data bursts at 64
antennas. Weight generation uses the pilot bursts and the gaps, and it comes
before precoding because the uplink weight deadline is a requirement and the
downlink has none. A symbol that waits behind weight generation keeps its
weights, because its bundles are pinned in the store (section 6.2).
Downlink precoding gets the remaining cycles.

6.1 Weight sets
---------------

Uplink runs and downlink runs share the array's two weight sets. Uplink runs
alternate between them as section 4.9 states. A downlink run is the REs of one
bundle in one symbol. The downlink holds up to two sets, one for the run that
issues and one for the next run, which is loaded while the first issues. It
loads one set at a time and asks only while no uplink load waits. Holding no
set it takes the one that the current uplink run does not hold, and holding
one it takes the other. dl always loads the oldest run that holds no set, so a
younger run never keeps a set that an older run waits for.

When an uplink load needs a set that the downlink holds, it takes the set back
as soon as the downlink load into it has finished, and mac pulses
``mac_dl_lost`` with the set on ``mac_dl_lost_set``. The run that held it
stops issuing, loads the same bundle again when a set is free and continues
with the next beat of its RE. An uplink load therefore waits at most for one
downlink load in progress (``NKR_QUADS`` quads and the store's answer), which
the 16-RE look-ahead buffer covers. A downlink load that finds its bundle
still in weight generation (load status WAIT) ends at once and frees the set,
and dl asks again 15 cycles later, so a run that waits for its weights never
holds a set. A downlink run that ends frees its set with ``dl_mac_free`` and
``dl_mac_free_set``.

An uplink run keeps its set until the first RE of the next uplink run leaves
the array, so the last run of a burst would hold one set for good. While dl
asks for a load, mac frees that set once eight cycles have passed with no
uplink RE in the buffer or at the input, and it closes the run. The next uplink RE opens a new run
and loads its bundle again, even when the bundle is the same.

6.2 Binding and pins
--------------------

The first RE of a downlink symbol (a tag whose frame, slot or symbol differs
from the previous RE, or the RE after a TLAST) binds the symbol at the root to
the newest generation whose pilot has completed, and the generation travels
with the layer frames. dl binds one of two pin contexts with that generation.
From then on the store keeps every bundle of the generation, so a newer pilot
of any bundle size cannot overwrite them. dl unpins a bundle when the last RE
of its run has issued its last beat and releases the context when the
symbol's last RE has done so. A context is bound again only after its release,
so a symbol never drops the pins of a symbol behind it in the queue. Each
load still checks the generation, and an RE whose bundle is invalid or no
longer holds its generation is output as zeros with INVALID or GEN_MISM,
never with other weights. A symbol whose bind fails gives GEN_MISM on every
RE, and a symbol at the root with no completed pilot since reset gives
NO_WEIGHTS.

6.3 Flow control and throughput
-------------------------------

A downlink RE waits in a queue of 16 REs, which is deep enough for the first
RE of the next run to be in it a full weight load before the current run has
issued its last beat. When the queue is full, ``dl_in_tready`` (or
``dl_up_dl_ready``) is low, so a symbol that cannot get the array is held at
the input. The interface datasheet (section 4.6) gives the number of REs
that dl can hold in all. An RE that needs weights opens a new run when
its bundle or symbol differs from that of the open run, and REs without
weights (flagged at intake) join no run. Up to four runs and four symbols are
tracked at a time. An RE leaves the queue for normalization only
once its run holds a loaded set, because beta comes with the load. Beats are
issued only with a place reserved in the 16-beat output FIFO, so
backpressure on the DL output stops the issue and no RE is dropped or
reordered.

With the array free, each run is loaded while the run before it issues, so
the downlink issues one beat a cycle (one RE every ``NKR_BEATS`` cycles) as
long as a run lasts at least ``NKR_QUADS + 16`` cycles: the load, the
normalization stages and the hand-over of the set. A run of 12 or more REs
meets this at 32 antennas and above. At 16 antennas a 1-PRB run lasts 12
cycles, so 1-PRB bundles there are bounded by ``(NKR_QUADS + 16) / 12``
cycles an RE instead. The array counts as free once no uplink RE waits,
because an idle uplink run gives up its set (section 6.1).

The dl unit test (``make test-dl``) precodes 200 REs on consecutive
subcarriers from the first subcarrier of a bundle, right after uplink
traffic, with the array and the DL output free. It measured the following
throughput, in cycles an RE at the output.

=========  ====  ==========  ==================  ==================
build      P     line rate   seed 1              seed 2
=========  ====  ==========  ==================  ==================
64x16      1     4           4.00                4.00
64x16      4     4           4.00                4.00
16x4       1     1           1.28                1.28
16x4       4     1           1.00                1.00
=========  ====  ==========  ==================  ==================

While uplink data bursts run at line rate at 64 antennas the array has no
free cycle, so the downlink throughput is zero and its input is held. At 16
and 32 antennas the downlink gets the cycles that detection leaves, less one
reload each time an uplink run takes a set back. The verification document
(section 5.5) lists the throughput measured at the top level with uplink
traffic.

6.4 Reset
---------

A core reset clears dl with the rest of the core, including the newest
generation and the calibration table (1.0 on every antenna). The DL input
stays closed until software sets the DL enable bit of ROLE again, as the
interface datasheet states (section 7). dl itself opens its input in the
second cycle after the release, so the enable alone decides when the first
beat is taken.

7. Budgets
==========

The budget below closes the 2 us (983 cycles) weight deadline for a four-chip
tree of depth two with 50 cycles per hop on error-free links. Cycles count
from the last beat of the bundle's last pilot RE. The measured column is the
deepest leaf (chip 3) of build a64_l16_c4 in tree_quad_full, seed 1, run at
CFG_BTO 983 with ``NKR_RUN_ARGS=+wready_trace make test-tree_quad_full``, in
which no bundle timed out, and read from the WREADY trace lines of the run
log by ``dv/bin/wready_steps``. It is taken for the bundle with the worst
exact weight-ready time of both slots (bundle 120 of the second). The bound monitor ``nkr_wready_mon`` stamps each step at the unit
ports: che_done at the leaf, the tag beat of the leaf's Gram frame leaving
gram, the last beat of the merged Gram frame entering inv at the root, the
last beat of the inverse frame leaving inv, the last beat of that frame
entering wgen at the leaf, and the metadata write that marks the bundle valid
there. Every other bundle of the slot was within 7 cycles of these figures in
each step.

=================================================  ======  ========
step                                               budget  measured
=================================================  ======  ========
che estimate final, first row written              40      65
gram 64 rows and pipeline                          80      83
two hops up, frames verified and merged            180     275
inv latency                                        300     270
two hops down, inverse frames                      150     194
wgen D load, 64 rows, rounding and write back      100     78
total                                              850     965
=================================================  ======  ========

The figures are those of ``make accept`` (tree_quad_full) on commit 03b7d5a,
whose deepest leaf was ready within 965 cycles over all 272 bundles, so it
meets the deadline by 18 cycles. The hops up take 95 cycles more than
planned. Each hop up adds about 100 cycles from tag beat to tag beat, 50 of
them on the line, and the merged frame of 56 beats takes about 70 cycles to
enter inv at the root. Each hop down adds about 97 cycles. inv and wgen are
faster than planned.

The budget ends at the metadata write that marks the bundle valid, which the
register on the store's read data and metadata in wgen does not touch. That
register also adds no cycle to the time at which a loaded set turns READY in
the array (section 4.7), so it adds nothing to the weight budget.

A single chip needs about 520 cycles. inv accepts one bundle every 80 cycles,
faster than the 96-cycle bundle period of 2-PRB bundles, so a delay drains.
With 1-PRB bundles the backlog waits in the store and the 2 us figure is
stated for bundles of two or more PRBs.

8. Arithmetic timing
====================

Before the stage counts were fixed, the arithmetic of the array and the Gram
unit was synthesized alone on ASAP7 (``make synth-probe``: the stock flow
through floorplan with ``SYNTH_ARGS = -noabc``, slow corner, 2,035 ps clock).
The figures below are register to register and include clock-to-output and
setup, without wire load.

=============================================  ========  ========  =======
stage                                          delay ps  slack ps  cells
=============================================  ========  ========  =======
18x18 multiply                                 1,288     747       2,111
24x18 multiply                                 1,354     681       2,618
complex MAC, four multiplies                   1,412     623       8,318
complex MAC, 3:2 row and 44-bit accumulate     1,308     727       1,295
44-bit accumulate alone                        597       1,438     434
24-bit accumulate alone                        565       1,470     249
16-to-2 carry-save stage, 40 bits              623       1,412     2,039
40-bit final add                               625       1,410     215
carry-save and final add in one stage          1,141     894       2,171
=============================================  ========  ========  =======

A trial placement of the same probes, not a make target, added 3 % to 19 %.
The stage rules follow from these figures. A complex 18x18 multiply-accumulate
takes two stages after its registered operands: the four multiplies, then the
3:2 row with the 44-bit add. A 16-input tree of 36-bit products takes one
stage of carry-save reduction and final add from registered products. A
24-bit modulo-2^24 beat accumulator takes one stage. Booth encoding made the
18x18 multiply faster (1,082 ps) at 7 % more cells and the 24x18 multiply
slower, so it is not used.

One complex MAC costs about 9,500 cells, so the Gram unit and the array
together hold about 3.5 million cells and the full-size design is far above
the size that routes in an hour. Place and route is therefore done on reduced
sizes or unit by unit.

8.1 Weight-store grant loop
---------------------------

The weight-store grants are combinational from the requests. Each requester
(the wgen loaders and writer, and gram) drives its request through logic after
its last register and takes the grant through logic into its own registers,
so one cycle holds three segments in two units. ``syn/nkr.sdc`` gives this
loop its own budgets instead of the half period that other shared ports get.
The budgets below hold for the ports ``wgen_rd_req``, ``wgen_wr_req``,
``gram_rd_req``, ``ld0_rd_req``, ``ld1_rd_req`` and the five matching
``wst_*_gnt`` outputs. che's estimate write ``che_wr_valid`` takes the store's
port ahead of every request, so it is budgeted as a request too, although che
drives it from a register. A unit that changes one of these segments must
keep it within its budget.

==================================  =========  ===========
segment                             budget ps  measured ps
==================================  =========  ===========
requester clock to request          450        315
request to grant in wst             500        302
grant to requester register         1,085      532
==================================  =========  ===========

The measured figures are the worst of the unit netlists at the slow corner.
The largest capture segment is ``wst_wgen_wr_gnt`` into the wgen write FIFO.

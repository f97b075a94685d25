===============================================
Nekkar-MIMO Tree Port and Weight-Store Ordering
===============================================

1 Tree port
===========

A tree port joins a chip to its parent or to one of its children. Each
direction of a port carries 256 data bits, a valid bit and a control marker
on the core clock ``clk``. Traffic is sent in units. A unit starts with a
beat whose control marker is set and goes on with the contiguous valid beats
whose marker is clear. A unit of one beat is a control beat, and a longer unit
is a frame of one header beat and 1 to 15 payload beats. The transmitter never
inserts an idle cycle inside a frame, so the receiver finds the type and the
end of every unit from the marker and the valid bit alone, even when data bits
are corrupted.

The wires of one direction are listed in the following table.

========  =====  ==============================================
Signal    Width  Meaning
========  =====  ==============================================
data      256    beat contents
valid     1      a beat is present
ctrl      1      the beat starts a unit (header or control beat)
========  =====  ==============================================

Upward traffic uses two virtual channels, Gram frames (VC0) and detector
frames (VC1). Downward traffic uses inverse frames (VC0) and downlink layer
frames (VC1). Both channels of a direction share one sequence space and one
replay buffer of 256 beats. Each channel has its own receive buffer of 256
beats and its own credits, so a channel whose receiver is full never blocks
the other. Field positions, types, states and timer values are given in
``rtl/include/nkr_link_defs.vh``.

The clients hand the link beat streams with a last marker (section 12.2),
and the link packs them into frames without regard to where a client packet
ends. The header records which payload beats carry the last marker, so the
receiving client sees the stream exactly as it was sent.

2 Beat formats
==============

2.1 Common fields
-----------------

Every header and control beat starts with the same fields, given in the
following table. An epoch field is meaningful only while its valid bit is
set. The acknowledgement and the credit limits are meaningful only while both
epoch valid bits are set.

==========  =======  ==========================================================
Field       Bits     Meaning
==========  =======  ==========================================================
type        3:0      unit type (section 2.3)
src_v       4        src epoch valid
dst_v       5        dst epoch valid
src         15:8     epoch of the sending port
dst         23:16    epoch of the receiving port as last taken from its INIT
ack         31:24    next sequence number the sender expects (cumulative)
limit0      39:32    credit limit of VC0 towards the sender
limit1      47:40    credit limit of VC1 towards the sender
crc         255:224  CRC-32 (section 3)
==========  =======  ==========================================================

Bits 7:6 and every bit not listed are sent as zero and ignored.

2.2 Frame header
----------------

A frame header carries the common fields and the fields of the following
table.

==========  =======  ==========================================================
Field       Bits     Meaning
==========  =======  ==========================================================
seq         55:48    sequence number of the frame
vc          56       virtual channel
start       57       payload beat 0 starts a client packet
len         63:60    payload beats minus one (0 to 14)
last        78:64    bit i set when payload beat i ends a client packet
==========  =======  ==========================================================

2.3 Unit types
--------------

The unit types are listed in the following table.

=========  =====  =======================================================
Type       Code   Sent
=========  =====  =======================================================
FRAME      0x1    by a port in UP, header of a frame
HELLO      0x8    by a port in LISTEN, every 64 cycles
INIT       0x9    by a port in SYNC, every 64 cycles until acknowledged
INIT-ACK   0xA    once for every INIT received
STATUS     0xB    after news, and every 64 cycles otherwise
NACK       0xC    after a dropped frame, once a gap
=========  =====  =======================================================

A type code that is not listed, a control beat of type FRAME and a frame
whose header type is not FRAME are handled as CRC errors.

3 CRC
=====

The CRC is CRC-32 with the polynomial 0x04C11DB7, initial value 0xFFFFFFFF,
no bit reflection and no final inversion. Bits are taken beat by beat from bit
255 down to bit 0. The CRC of a frame covers every payload beat and then the
header beat, with its crc field taken as zero. The CRC of a control beat
covers the whole beat with its crc field taken as zero.

The CRC sits in the header, so a frame is staged completely, and its payload
CRC computed, before its header is sent. The payload goes first in the CRC
because the acknowledgement and credit fields of the header are filled in
only when the header is sent. The transmitter then finishes the CRC with one
more beat step over the header. Replays send the stored payload with a fresh
header in the same way. Staging adds up to 16 cycles per hop at the
transmitter, and the receiver needs the whole frame to check it before it is
used. With 50 cycles of wire a detector beat at line rate takes at most 99
cycles from client to client (section 12.6), against the 90 cycles a hop that
the weight budget allows for 16-beat frames.

The RTL file list also ships ``nkr_crc32``, which no module of ``nkr_top``
instantiates. It computes the same CRC in reflected form (register bit i is
bit 31 - i of the CRC, data bit i is beat bit 255 - i) as a reference for the
unit test of the common modules. The link computes the CRC in its own pipeline
(section 12.4).

4 Link session
==============

4.1 States
----------

A port is in one of the states of the following table.

======  ==========================================================
State   Behaviour
======  ==========================================================
QUIET   after core reset; sends nothing and drops every unit
LISTEN  sends HELLO; waits for any good unit of the partner
SYNC    has an epoch; sends INIT until acknowledged; no frames
UP      partner epoch recorded and own INIT acknowledged; frames
======  ==========================================================

A port holds its own epoch and, once it has taken an INIT, the recorded
epoch of its partner. A session is the pair of the two epochs. Every unit
other than HELLO carries both, so a unit is always tied to one session.

4.2 Leaving reset
-----------------

A core reset clears every register of the port, its epoch included. The port
then stays in QUIET for ``NKR_LINK_QUIET_CYC`` cycles (1024), which must
exceed the round trip of the hop (twice the one-way latency of the SerDes and
the wire) plus 64 cycles. During this time every unit that the previous life
of the port sent, and every unit the partner sent before it saw the last of
those, is delivered and dropped.

In LISTEN the port sends HELLO every 64 cycles. The first good unit of the
partner gives the echo, that is the partner's record of this port's epoch
(the dst field, or none if dst_v is clear). The port takes the echo plus one,
modulo 256, as its new epoch, or 0 when the partner has no record, and enters
SYNC. The unit itself is not otherwise used. A port that receives HELLO
answers with STATUS (with INIT while it has no record), so the listening port
does not depend on traffic to learn its echo.

The new epoch therefore always differs from the one the partner holds, and
the quiet time makes sure the echo is not older than the partner's record.
Both are needed, and section 11 shows the failure of each alone (cases L1
and L2).

4.3 INIT and acknowledgement
----------------------------

A port in SYNC sends INIT every 64 cycles. Its INIT is acknowledged by any
good unit of the partner whose src equals the recorded partner epoch and
whose dst equals the port's own epoch. INIT-ACK is the usual such unit, but a
STATUS, a NACK, an INIT or a frame header acknowledges as well, so a lost
INIT-ACK is repaired by the next unit. A port enters UP once it has a record
and its INIT is acknowledged.

A port answers every INIT with one INIT-ACK. An INIT whose src differs from
the record, or that arrives while there is no record, starts a new session
at the receiver, exactly once for each new partner epoch:

1. The port flushes its session state (section 4.4).
2. It records the new partner epoch.
3. It returns to SYNC and sends its own INIT, because the partner may have no
   record of this port.

An INIT whose src equals the record is a repeat. It is answered and has no
other effect.

4.4 Flush
---------

A flush empties the replay buffer and the receive buffer, sets the next
sequence number, the acknowledged base and the expected sequence number to 0,
clears both credit counters of both channels and sets the credit limits seen
to ``NKR_LINK_CREDITS`` (16). Frames that the clients have not yet handed to
the link are kept and sent in the new session. Beats already read from a
receive buffer stay queued for the client, and a packet that the flush cuts
ends with last on its final delivered beat (section 12.2). After a flush the
receiver drops beats until the first beat that starts a client packet (a
payload beat 0 with start set, or the beat after one with its last bit set),
because the rest of a packet begun in the old session is lost.

4.5 Frames across a reset
-------------------------

Frames that a port sent just before its core reset can still be accepted by
the partner while the partner is in the old session. The partner drops them
once the new INIT has flushed it, because they carry the old epoch. The
receiver never accepts a frame of a session other than its current one.

5 Sequence numbers, acknowledgement and replay
==============================================

Each direction has one sequence space of 8 bits, shared by both channels. A
frame gets the next sequence number when it is first sent and keeps it in
every replay. The replay buffer holds 16 slots of 16 beats, one for each
sequence number modulo 16, so at most ``NKR_LINK_WINDOW_MAX`` (16) frames are
outstanding.

The ack field is the receiver's next expected sequence number. It travels in
every INIT-ACK, STATUS, NACK, in-session INIT and frame header. A transmitter
that receives ack a frees the outstanding frames before a. An ack more than the
outstanding count ahead of the base cannot happen and is dropped with a link
error.

The receiver takes the difference d = (seq − expected) mod 256 of a frame
with a good CRC in the current session:

- d = 0: the frame is accepted into its channel's receive buffer.
- d from 1 to 127: a frame was lost. The frame is dropped and a NACK is sent,
  unless one is already outstanding.
- d from 128 to 255: a duplicate. The frame is dropped and answered with
  STATUS.

A frame with a CRC error is dropped and a NACK is sent, unless one is already
outstanding. The outstanding NACK is cleared when the expected frame is
accepted. A transmitter that receives NACK first takes its ack and then resends
every outstanding frame from the base (go-back-N).

The replay timer runs while frames are outstanding. It restarts when the base
advances and when the base frame is sent again. After ``NKR_LINK_REPLAY_CYC``
cycles (512, more than the round trip) the transmitter resends from the base.
The timer repairs a lost NACK and a lost last frame.

6 Credits
=========

Credits count receive slots of 16 beats. Each channel has
``NKR_LINK_CREDITS`` (16) slots in each direction. The receiver counts the
slots its client has released since the session began (freed, 8 bits) and
advertises the limit freed + 16 modulo 256.
The transmitter counts the frames of the channel it has given a sequence
number since the session began (used, 8 bits). It may start a new frame of
the channel only while (limit − used) mod 256 is above zero. Replays use no
credit. Every unit with the session's epochs carries both limits, and the
newest overwrites the one held, so a lost STATUS is repaired by the next
unit. A limit more than 16 ahead of used cannot happen and is dropped with a
link error. The check counts a frame started in the same cycle, so a limit
that moved backwards is dropped too and the credits can never go negative.

A frame accepted with its channel's receive buffer full cannot happen and is
a link error.

7 Transmit order and timers
===========================

Units are sent whole, and a control beat is sent only between units. When
the wire is free, the port sends the first of these that is due:

1. NACK
2. INIT-ACK
3. INIT (SYNC, every 64 cycles)
4. STATUS after news (an INIT, HELLO or duplicate received, a frame accepted
   or a slot released)
5. replay of outstanding frames
6. a new VC0 frame, then a new VC1 frame
7. HELLO (LISTEN, every 64 cycles)
8. STATUS when its timer expires (64 cycles after the last unit of this port)

The timers are given in the following table.

=====================  ======  ========================================
Timer                  Cycles  Use
=====================  ======  ========================================
NKR_LINK_QUIET_CYC     1024    QUIET after core reset
NKR_LINK_HELLO_CYC     64      HELLO repeat
NKR_LINK_INIT_CYC      64      INIT repeat
NKR_LINK_STATUS_CYC    64      STATUS repeat
NKR_LINK_REPLAY_CYC    512     replay from the base
NKR_LINK_DOWN_CYC      4096    link down
=====================  ======  ========================================

8 Link down and reset
=====================

A port that receives no good unit for ``NKR_LINK_DOWN_CYC`` cycles outside
QUIET, or that leaves UP because of a flush, reports link down in the sticky
LINK_DOWN error bit, which has an interrupt enable and records every entry.
The STATUS bit of the port (interface datasheet, section 6.1) shows the port
in UP. A silent port stays in UP, so its STATUS bit stays set, and the bit is
clear only while the port is not in UP. Link down changes nothing else, so the
link comes back by itself once the partner answers.

A core reset of one end while the link is up runs as follows. The reset port
goes through QUIET, LISTEN and SYNC and sends INIT with an epoch one above the
partner's record. The partner flushes once, records the epoch, answers with
INIT-ACK and sends its own INIT, which the reset port records. Repeated INITs
of either end are answered and have no other effect. Both ends then enter UP
in a new session with sequence numbers and credits from zero. A reset of both
ends works alike, with each end taking epoch 0 from the other's empty record.

9 Weight-store slot ordering
============================

9.1 Slots and generations
-------------------------

The weight store allocates its physical bundle slots from a free list. This
replaces a fixed slot for each bundle index, because with a bundle size change
a pilot could otherwise overwrite slots that a bound downlink symbol has yet
to read. The store holds ``NKR_BUNDLES + 8`` slots (144 at 136 bundles), of
which 8 are spare (section 9.5).

A slot holds its state (free, estimating, estimated, waiting for D, valid or
invalid), its generation entry, its bundle index, a count of registered
accesses and a pin bit for each bound downlink symbol. A generation table of
four entries holds the live generations. An entry holds the key (system frame
number, slot and symbol of the pilot), the configuration snapshot, a
superseded flag and the map from bundle index to slot. A map entry is not yet
written, held (with its slot), no slot (che found the free list empty) or
freed.

9.2 Operations
--------------

The slot table takes one operation a cycle, chosen by the fixed priority of
the following table. The row port of the SRAM takes one access of 4 rows a
cycle, with che first, then uplink loads, downlink loads, wgen and gram.

========  ================  =====================================================
Priority  Operation         Effect
========  ================  =====================================================
1         che allocation    first free slot is taken and tagged, or the map entry
                            becomes no slot and the bundle is invalid with an error
2         retire            an access that has read or written its last row ends
3         register          a waiting request is looked up (UL, DL, wgen, gram)
========  ================  =====================================================

che never waits, because its request has the first priority. Slots are
released outside the operation port (section 9.4), so a burst of accesses
cannot hold back the free list. Retires and registrations wait at most a few
cycles.

9.3 Access rules
----------------

Every access to a bundle's rows registers first, and registration compares
the requested key and bundle with the map and the slot's tag. The outcomes are
given in the following table.

=====================================  ==========================================
Map entry and slot state               Outcome of a load (UL or DL)
=====================================  ==========================================
key not in the table                   refused with the mismatch flag
bundle the pilot never opened          refused, zeros and the invalid error flag
freed                                  refused with the mismatch flag
no slot, or slot invalid               refused, zeros and the invalid error flag
slot in progress                       parked until a bundle state changes
slot valid                             registered, rows read, then retired
=====================================  ==========================================

gram registers on an estimated slot and wgen on a slot waiting for D. Both
drop their work silently when the generation is gone or the entry is freed,
and both leave an invalid slot invalid. Invalid is final, so a gram or wgen
pass that ends after a bundle timeout or an invalid inverse frame leaves the
bundle invalid. A parked request is retried only after a bundle state
changes, so it does not take the operation port every cycle.

9.4 Superseding and freeing
---------------------------

A generation is superseded when the first bundle of the next pilot is
allocated. A downlink symbol is bound to the newest generation whose pilot
has completed when the symbol starts. The bound symbol pins every bundle it
has not yet registered. It advances its next bundle when a load is
registered or refused, and it ends after its last bundle or when the symbol
ends. Loads come after the pilot of their generation has completed, so a
bundle that the pilot never allocated never will be, and its load is refused
as invalid at once.

Every slot of a superseded generation that has no registered access, no
pending gram or wgen pass, no che hold and no pin is released in the same
cycle, whatever its state, and its map entry becomes freed. The slot joins
the free list in the next cycle. A superseded generation entry is released,
and its key forgotten, once it holds no slot and no downlink symbol is bound
to it.

9.5 Spare slots
---------------

The legal input timing of the weight store has three parts:

- the bundles of one pilot are written at least one bundle period apart
  (48 cycles with 1-PRB bundles),
- when che needs a slot for bundle b of a new pilot, every bundle of an older
  generation that starts before the end of bundle b + 1 is valid or invalid,
  has no uplink, gram or wgen access outstanding, and has been loaded by a
  downlink symbol bound to it,
- pilots are at least one symbol period apart, so every slot of a
  generation has been released before the next one is superseded.

The second part is the specification's requirement that a downlink symbol
finishes its intake before a newer pilot overtakes it, with one bundle of
margin. An uplink load meets it because an uplink RE precedes the next pilot
by at least one symbol period and the bundle timeout is shorter than that.

A generation is superseded only by the first allocation of the next pilot,
and a slot joins the free list one cycle after its last holder lets it go, so
che needs spare slots. The first bundle of a pilot needs one, because every
slot of the older generation is still held when it is allocated. The second
bundle can need another, when a downlink symbol bound to the older generation
ends without loading its bundles in the cycle before che asks for the slot
(section 11, case W3). In the model of section 10.3 che never finds the free
list empty under this timing with two spare slots, and finds it empty with
one. The store has 8. The free list can also be empty when the active PRB
range of the new generation ends below that of a downlink symbol bound to an
older generation. The pilot then never overtakes the symbol, which pins its bundles
above the new range, and the store needs one slot for each of them. Software
must therefore let such a symbol end before it narrows the PRB range.

10 Models
=========

10.1 Runs
---------

Both protocols are model-checked with Rumur (``make model``). The link model
(``dv/protocol/nkr_link.m``) holds two ports and a FIFO channel in each
direction that may lose any unit and corrupt any frame, and either port may
take a core reset at any point. The weight-store model
(``dv/protocol/nkr_wst.m``) runs the slot table cycle by cycle with che, gram,
wgen, one uplink load, an input FIFO of one uplink data RE with the hold on
its generation, one downlink symbol, pilots, inverse results and bundle
timeouts as inputs.

The runs and their results are given in the following table. Times are the
wall time of each verifier in ``make model``, one core each, on the
development machine while it was loaded about six times over its cores.
Every run has a limit of 300 s.

==============  ==========================================  =========  ========  ===================
Run             Configuration                               States     Time (s)  Result
==============  ==========================================  =========  ========  ===================
link            resets, losses and corruption, 1 VC         169,295    249       no error
link channels   losses, 2 VCs, 1 credit a VC, no reset      14,036     11        no error
link rule 0     epoch register cleared by reset (plan)      5          0         case L1 found
link rule 1     echo without quiet time                     52         0         case L2 found
wst             legal timing, 2 spare slots, liveness       1,130,737  55        no error
wst spare 1     legal timing with one spare slot            61,801     1         case W3 found
==============  ==========================================  =========  ========  ===================

The two weight-store rows are from a later ``make model`` run with the
uplink FIFO and hold in the model. An earlier run of the same wst model on
a more heavily loaded machine took 217 s.
The link run used 62 s of processor time. Generating and compiling the link
verifier takes about 30 seconds more on an unloaded machine and three
minutes on the loaded one.

10.2 Link model
---------------

The link model has sequence numbers of 2 bits, a replay window of 2 frames,
2 credits a channel with counters modulo 3, epochs of one bit, and channels
that hold one unit. Frames flow from port 0 to port 1. Acknowledgements and
credits therefore travel in control beats, which hold the same fields as a
frame header. The reset run has one virtual channel. The channel run has two
virtual channels in one direction, one credit a channel with counters modulo
2, losses but no corruption and no core reset. Channels that hold two units
(714,734 states) and a channel run with two credits (688,210 states) ran past
five minutes on a loaded machine, so both were cut to the sizes above. A
corrupt frame differs from a lost one only in that it asks for a NACK at
once, which the reset run covers.

It checks the following:

- a unit is taken in a session only if both ends hold each other's current
  life (checker incarnation numbers, independent of the epochs),
- the receiver's expected number lies between the transmitter's base and its
  next number, and for each channel the frames sent less those accepted
  equal the frames outstanding beyond the expected one, so no frame is lost,
  duplicated or reordered,
- the credits seen by the transmitter are never negative or above the receive
  buffer, and never ahead of the slots the receiver has released,
- no acknowledgement, credit limit or sequence number outside its window, and
  no receive buffer overflow,
- progress: from every reachable state, once the faults stop, a frame of
  channel 0 is accepted within 16 cycles while the consumer of channel 1 is
  held for good (channel run), and a frame is accepted within 40 cycles
  (reset run).

Rumur offers liveness properties (from every state a state satisfying the
property must be reachable), but their proof did not finish in five minutes
at these sizes. Progress is therefore a bounded-progress invariant. For every
reachable state an invariant function copies the state and runs the protocol
forward under one fair schedule: each cycle both ports receive, the consumer
of channel 0 takes a frame, and each port sends its most urgent unit, new
channel-1 frames before channel-0 frames. The replay timer fires after 6
cycles without progress and the status timers every 4 cycles, alternating
between the ports.

10.3 Weight-store model
-----------------------

The weight-store model follows sections 9.3 and 9.4. It has 4 slots (2
bundles and 2 spare), 2 generation entries, bundles of one row, a bundle
period of 3 cycles, and two layouts over 4 PRBs (2 bundles of 2 PRBs, and
bundles of 3 PRBs whose second one ends at the range end), so a pilot can
change the bundle size and the bundle boundaries do not line up. Slots are a
Rumur scalarset, so states that differ only in slot numbers are stored once.
It checks the following:

- a slot is never taken while an access is registered on it, and is released
  only without a registered access or a pin,
- a downlink symbol bound before its generation was superseded is never
  refused with the mismatch flag, and neither is an uplink RE queued in the
  input FIFO, whose generation stays in the table while it is queued,
- every row read carries the key and bundle the reader asked for,
- a load is refused with the mismatch flag only when the rows are no longer
  held by the store or belong to a superseded generation, a load of a bundle
  the pilot never opened is refused as invalid, and uplink loads for keys
  that are not in the table are among the inputs,
- map entries and slot tags agree, and no slot is held twice,
- live generation keys are distinct,
- che never finds the free list empty and the generation table never
  overflows under the legal timing, except that the free list may be empty
  while a superseded generation holds slots through queued data (interface
  datasheet, section 6.9), which 2 bundles and 2 spare slots never reach,
- liveness (Rumur ``liveness``): from every state, a state is reachable in
  which every access has ended, no downlink symbol is bound and no superseded
  generation remains.

10.4 What the models leave out
------------------------------

The link model leaves out:

- beats inside a unit: a unit arrives whole, and corruption is a flag on it,
- the CRC computation,
- frames in both directions at once,
- more than one unit in flight in each direction, so a unit never overtakes
  the loss of an earlier one on the same line,
- two virtual channels together with core resets or with corruption, and two
  credits a channel in the channel run,
- exact timer values: the replay and status timers expire only when nothing
  of the port is in flight, and the quiet time is modelled by its effect
  (all earlier units delivered) rather than as a count,
- link-down detection,
- progress under schedules other than the one of section 10.2.

The weight-store model leaves out:

- input timing that breaks the legal timing of section 9.5 (an earlier model
  with any timing explored 11 million states without finishing in five
  minutes, and this one was not run so),
- a change of the active PRB range between generations,
- more than one uplink load, one queued uplink RE and one downlink symbol at
  a time, and uplink loads of a superseded generation other than the queued
  RE,
- the CFG_BTO limit of the uplink hold, because under the legal timing the
  queued RE leaves before it,
- a downlink symbol that starts after a newer pilot has asked for its first
  slot, which the legal timing excludes,
- bundles of more than one row, so a reader never meets a bundle that is
  half written, and more than two bundles a generation,
- the gram, wgen and che holds of section 9.4 outside their registered
  accesses,
- the FIFO order of the free list, because slots are interchangeable,
- the contents of rows, the Gram merge and the child timeouts.

11 Cases found
==============

Each case below was found by a model run and becomes a directed test.

L1 (epoch register cleared by reset). Port A sends INIT with epoch 0 and takes
a core reset while the INIT is in flight. Its epoch is 0 again. Port B takes
the old INIT and records epoch 0 for the dead life, then takes the new INIT(0)
as a repeat. B stays in a session with a life of A that no longer exists, so
B acknowledges and credits against state that A cleared. The same mechanism
gives the case of a chip whose partner's next sequence number is 37 when it
is reset alone. Test: reset one chip's core with an INIT in flight and in
mid-traffic, and check that the partner flushes exactly once and that no frame
is lost or duplicated after both ends are up.

L2 (echo without quiet time). Both ports leave reset and exchange HELLO. Port
A takes epoch 0 from B's empty record, sends INIT(0) and takes a core reset
before the INIT lands. The new life of A takes its echo from a HELLO of B
that was sent before B saw the old INIT, so it chooses epoch 0 again. B
records the old INIT and takes the new one as a repeat, as in L1. Test: reset
a port twice within one round trip while its partner is leaving reset.

L3 (HELLO not answered). With a partner that had nothing to send, a port in
LISTEN waited for a unit that never came, because the partner's status timer
kept colliding with the HELLO. The rule that HELLO is answered with STATUS
fixes it. Test: reset one chip while its partner is idle and check that the
link comes up.

L4 (frames across a reset). A frame sent just before its sender's core reset
was accepted by the partner, which was still in the old session. This is
allowed (section 4.5). Test: reset a transmitter with frames in flight and
check that each is accepted at most once and none after the partner's flush.

W1 (release just before che needs the slot). Generation G holds all 3 slots.
A new pilot starts and bundle 0 of G times out just before che asks for a
slot for bundle 0 of the new pilot. The walker has had no cycle to free the
slot, so the free list is empty. Before the margin was required, the same
happened with 4 slots while retires had priority over the walker and took the
operation port for three cycles in a row. The walker now comes before retires, and the legal timing
requires one bundle of margin. Test: time out a bundle of the old generation
one cycle before the new pilot's bundle is written (expect the no-slot error
flag and an invalid bundle, never stale weights), and once one bundle period
before (expect no error). Since slots are released at once (section 9.4), the
model without the bundle of margin explored 1.8 million states without an
empty free list before it was stopped, and the case is no longer a run of
``make model``.

W2 (walker passing an unloaded bundle). The walker skipped a superseded
bundle without a slot while the bound downlink symbol had not yet reached it,
released the generation entry, and left the symbol bound to a released entry.
A generation entry is now released only while no downlink symbol is bound to
it. Test: bind a downlink symbol to a generation with an invalid
bundle, start a new pilot, and check that the symbol's later bundles are still
loaded with the right generation.

W3 (downlink symbol ending before che asks). Generation G holds every slot
but one and is superseded by the first allocation of the next pilot, which
takes the last free slot. A downlink symbol bound to G just before that
allocation ends without loading its bundles one cycle before che asks for a
slot for the second bundle. G's slots are released in that cycle and are
free one cycle later, so che finds the free list empty with one spare slot.
Test: end a downlink symbol bound to the older generation one cycle before
che's second allocation of a new pilot, and check that the bundle gets a
slot.

12 Tree port unit
=================

12.1 Structure
--------------

The unit ``nkr_link`` holds three ports of the same design
(``nkr_link_port``), one to the parent (up) and one to each child (dn0 and
dn1). A port contains a transmit staging queue for each channel, the
transmit datapath with the replay buffer, the receive pipeline with the CRC
check, a receive buffer for each channel and the session control. The three
buffers of a port use the RAM wrapper (``nkr_ram_1r1w``, 256 words of 256
bits each), and the staging queues hold 32 beats each. All ports run on
``clk`` and reset with ``rst_n``.

The role inputs select the active ports. The up port is active while
``cfg_parent_en`` is set and ``cfg_root`` is clear, and port dn0 or dn1 while
its bit of ``cfg_child_en`` is set. The role inputs are registered, so a
change takes effect one cycle later. An
inactive port is held cleared as after a core reset, so it sends nothing,
accepts no client beat and drops every received unit. It starts a new epoch
when it becomes active.

12.2 Client interface
---------------------

Every client stream has ``valid``, ``data[255:0]``, ``last`` and ``ready``,
and a beat moves in a cycle in which valid and ready are both high. A stream
carries client packets of any length, each ending with ``last``. The streams
are listed in the following table.

=====================  =========  ====  ===  ======================================
Stream                 Direction  Port  VC   Ready
=====================  =========  ====  ===  ======================================
``gram_up_*``          in         up    0    ``lnk_up_gram_ready``
``post_up_*``          in         up    1    ``lnk_up_det_ready``
``inv_dn_*``           in         dn0   0    ``lnk_dn_inv_ready``
                                  dn1
``dl_dn_*``            in         dn0   1    ``lnk_dn_dl_ready``
                                  dn1
``lnk_up_inv_*``       out        up    0    ``wgen_up_inv_ready``
``lnk_up_dl_*``        out        up    1    ``dl_up_dl_ready``
``lnk_c0_gram_*``      out        dn0   0    ``gram_c0_ready``
``lnk_c0_det_*``       out        dn0   1    ``post_c0_det_ready``
``lnk_c1_gram_*``      out        dn1   0    ``gram_c1_ready``
``lnk_c1_det_*``       out        dn1   1    ``post_c1_det_ready``
=====================  =========  ====  ===  ======================================

A downward stream goes to every active child port. Its ready is high only
when every active child port can take the beat or skips it, so a beat is
never held back for one child while the other takes it. It stays low while no
child port is active.

A child port whose partner is down skips the downward streams. The port is
down while it is not in UP, and after 512 cycles (eight times
``NKR_LINK_STATUS_CYC``) without a good unit from its partner. The choice is
made for each packet at its first beat, so a packet that starts while the
port is down is dropped whole for that port. A packet already under way goes
on into the port while the port takes its beats, and is cut there at the
first beat that the port cannot take. The port's staging queue then abandons
the packet. It closes the open frame by its idle timer before it takes the
next packet, so the next packet starts a frame with the start flag set. Every
dropped or cut packet raises LINK_DOWN at its last beat.

A receive buffer holds back the newest beat of an unfinished packet until the
next beat of that packet has been read from the buffer, because that beat may
have to carry the packet's end. It sets last on the held beat, or on the beat
on its way from the RAM, when a flush empties the buffer and when a payload
beat 0 with start set arrives while a packet is open, which is how an
abandoned packet shows. The last beat of a packet is never held. A client
must therefore finish a packet that it has begun, or the newest beat it sent
waits at the receiver. The clients of this design send every packet they
begin to its end.

A channel closes its open frame when it holds 15 beats or when no beat has
arrived for ``NKR_LINK_FLUSH_CYC`` (8) cycles. A client that sends packets of
16 beats at 16 beats in 20 cycles (detector frames of five REs) therefore
gets frames of 15 payload beats, and a packet tail waits at most 8 cycles
after the stream goes idle. ``NKR_LINK_FLUSH_CYC`` must lie between 3 and
16, and the staging queue does not elaborate with another value. The idle
close takes the payload CRC from its register, which holds the CRC of the
last beat only three cycles after that beat is taken (section 12.4), and the
idle count is four bits wide. The Gram and inverse channel (VC0) also closes
the frame at the last beat of every packet, because the tails of those
packets are on the weight deadline and the channel carries only about one
packet a bundle period.

Ready stays low during a core reset and in the first cycle after it. A beat
offered in that cycle is taken in the next one. Output valid stays low during
a core reset.

12.3 Ports
----------

The ports of ``nkr_link`` besides the client streams of section 12.2 are
listed in the following table.

=====================  ====  =======  ===============================================
Port                   Dir   Width    Meaning
=====================  ====  =======  ===============================================
``clk``                in    1        core clock
``rst_n``              in    1        core reset, active low, asynchronous
``cfg_root``           in    1        this chip is the root
``cfg_parent_en``      in    1        the up port is used
``cfg_child_en``       in    2        ports dn0 and dn1 are used
``up_tx_*``            out   1, 1,    line to the parent (valid, ctrl, data)
                             256
``up_rx_*``            in    1, 1,    line from the parent
                             256
``dn0_tx_*``           out   1, 1,    line to child 0
                             256
``dn0_rx_*``           in    1, 1,    line from child 0
                             256
``dn1_tx_*``           out   1, 1,    line to child 1
                             256
``dn1_rx_*``           in    1, 1,    line from child 1
                             256
``lnk_link_up``        out   4        port in UP (bit 0 up, 1 dn0, 2 dn1, 3 zero)
``lnk_state``          out   6        port states, two bits a port in that order
``lnk_stale_epoch``    out   3        pulse, a frame of another session was dropped
``lnk_err``            out   32       error pulses in the ERR register layout
``lnk_cnt``            out   16       counter increments in the counter layout
=====================  ====  =======  ===============================================

``lnk_err`` sets LINK_CRC for a unit that failed its CRC or its format check
and for a link error (sections 5 and 6), REPLAY for every go-back from a NACK
or the replay timer, and LINK_DOWN for each entry into link down
(section 8) and for each downward packet dropped or cut at a child port
(section 12.2). ``lnk_cnt`` counts the same CRC and replay events in the CRC and
REPLAY counters, once a cycle for all three ports together.

12.4 CRC pipeline
-----------------

The CRC of a 256-bit beat is linear in the beat and the CRC before it, so it
is split into a beat contribution and a 32-bit step. Each stage holds one XOR
tree per output bit, as listed in the following table.

======  ========================================  ==========  ===========
Stage   Function                                  XOR inputs  XOR2 levels
======  ========================================  ==========  ===========
1       contribution of each of 8 groups of 32    32          5
2       groups folded                             8           3
3       step: CRC before times the beat matrix,   33          6
        plus the contribution
======  ========================================  ==========  ===========

The CRC therefore takes three stages, each well inside the 2,035 ps period at
the slow corner. The matrices are computed from the polynomial at
elaboration. The transmitter runs stages 1 to 3 on every staged beat to get
the payload CRC, and again on the header as it is sent. The receiver runs
them on every received beat and adds one stage for the header step and one
registered compare, so a unit is decided two cycles after its last beat
leaves stage 2.

12.5 Credit loop
----------------

The credit loop of a channel starts when a frame is started and ends when the
limit that returns its slot arrives. Its length for a full frame over a
50-cycle hop is given in the following table.

=============================================  ======
Step                                           Cycles
=============================================  ======
transmit pipeline to the line                  4
wire                                           50
frame on the line                              15
receive pipeline and decision                  5
client reads the slot at one beat a cycle      15
STATUS waits for a frame in the other          16
direction
transmit pipeline, wire and receive pipeline   59
total                                          164
=============================================  ======

Detector frames of 15 payload beats at 0.8 client beats a cycle start every
18.75 cycles, so the loop needs 9 credits. Each channel has 16, which also
covers a receiving client that stalls for about 100 cycles. The
acknowledgement loop is about 147 cycles and needs 8 outstanding frames, well
inside the window of 16. The replay timer (512 cycles) and the quiet time
(1024 cycles) exceed the round trip of about 150 cycles.

12.6 Measured figures
---------------------

The unit testbench (``make test-link``) joins a parent and two children
through a SerDes model with 50 cycles each way. Its figures for seed 1,
unless stated, are given in the following table.

==================================================  ==============
Figure                                              Value
==================================================  ==============
detector channel of each child, offered at 0.8      0.800 taken
beats a cycle, both children at once
credit stalls at that rate                          0
line use at that rate (headers included)            85.3 %
worst beat latency at that rate, client to client   99 cycles
one beat on an idle link, client to client, VC0     67 cycles
and VC1                                             and 73 cycles
worst beat latency after one corrupted frame        234 cycles
detector credits in use at most, of 16              9
frames outstanding at most, of 16                   8
link up after a core reset, seeds 1 to 3            1158 to 1270
worst delivery after send or last error, random     341 cycles
traffic with backpressure, CRC errors and lost
control beats, seeds 1 to 3
packets cut by a flush at slow sinks and ended      2
with last, seeds 1 to 3
longest stall of a downward stream while child 1    371 to 411
is held in reset for 8,000 cycles, seeds 1 to 3     cycles
==================================================  ==============

A replay therefore costs about 135 cycles at line rate. The line use is above
the 80 % of the detector data because post sends a tag beat with every five
REs and the link adds one header for every 15 beats. The testbench requires
every beat to be delivered within 2,048 cycles of its send or of the last
error, whichever is later, and the link to come up within 2,000 cycles of a
reset.

12.7 Verification
-----------------

The unit testbench drives random packets on all six client streams with
random backpressure and checks that each of the eight receiving clients gets
exactly the beats its driver sent, in order, with the downward streams going
to both children. It corrupts one beat in 700 and drops one control beat in
20 on all four lines, corrupts chosen header, payload and control
beats, and checks the CRC of every unit sent against a bit-serial CRC. The
cases of section 11 are directed scenarios: L1 as a reset of each chip
alone in mid-traffic with the partner's next sequence number far from zero
and as a reset of either end during INIT, L2 as two resets of the child
within one round trip while the parent leaves reset, L3 as a reset with an
idle partner, and L4 as a reset of the transmitter with frames on the line.
Each checks that both ends of an affected link flush once and that a child
reset leaves the other child's link alone, that beats are lost only when
they were sent before both ends were up again or belong to a packet begun
before then, and that a client beat offered in the first cycle after the
reset is taken. Every sink checks that no packet runs into the next without
last and that no packet resumes without its start. The one-beat packets on an
idle link must reach the Gram and inverse sinks at least six cycles sooner
than the detector and layer sinks of the same line, because VC0 closes its
frame at the last beat. Two more scenarios reset
child 0 while the parent's clients read slowly, so that the flush cuts the
packets being read out (at least one must be cut), and hold child 1 in reset
for 8,000 cycles under downward traffic at 0.9 beats a cycle, where the
downward streams must never wait more than 1,024 cycles and child 0 must lose
no beat. The whole run is repeated with the RAM wrapper mapped to the
register-file macros.

The bound checker (``dv/checkers/nkr_link_chk.sv``) asserts on every port
that the credits seen by the transmitter and the receive buffer occupancy
stay within 0 and 16, that the replay pointers keep the order base, resend,
next within the window, that the acknowledgement and the expected sequence
number only move forward, and that nothing is taken, offered or sent in
reset, that a flush leaves both receive buffers empty and that no frame is
accepted in the cycle of a flush. ``formal/link/nkr_link.sby`` proves the
same credit, replay and acknowledgement properties of the port control with
abc pdr, unbounded, with the partner, the line and the buffers as free
inputs.

``formal/link/nkr_link_e2e.sby`` checks frame delivery on the RTL of two
whole ports (staging queues, transmit datapath, receive pipeline, receive
buffers and control) joined by two lines. A line may lose any beat and flip
bit 0 of any beat, at most one flipped beat a unit. Either port may be
cleared at any cycle, as after its own core reset, and both clients of
either port send freely while every receiving client reads freely. The
payload is abstracted by data independence: every client beat is zero except
two beats of one channel of port A, chosen freely, which carry a mark in
data bit 0 (the first) and bit 1 (the second). The build uses the smallest
sizes the RTL's address widths allow and short timers, given in the
following table (the quiet time still exceeds the round trip and a HELLO
period, and the flush timer the CRC pipeline), parity in place of the CRC
(it detects a single flipped bit as CRC-32 does), and a RAM wrapper that
keeps data bits 0 and 1 and asserts that every write is zero above them.

=====================  =========  ========
Constant               Proof      Design
=====================  =========  ========
NKR_LINK_CREDITS       2          16
NKR_LINK_WINDOW_MAX    2          16
NKR_LINK_REPLAY_SLOTS  2          16
NKR_LINK_PAYLOAD_MAX   2          15
NKR_LINK_STAGE_BEATS   4          32
NKR_LINK_STAGE_FRAMES  2          4
NKR_LINK_QUIET_CYC     32         1,024
NKR_LINK_HELLO_CYC,    4          64
INIT_CYC, STATUS_CYC
NKR_LINK_REPLAY_CYC    32         512
NKR_LINK_DOWN_CYC      128        4,096
NKR_LINK_FLUSH_CYC     3          8
=====================  =========  ========

The first session comes up without faults, clears or client traffic, after
which every input is free. The proof shows that each tracked beat is
delivered at most once and only on its own channel of port B, that nothing
is read or delivered that was not handed to the link and sent, that a
tracked beat is never read or delivered after a flush of port B found it
sent and unread or a clear of port B found it undelivered, and that the
second beat is delivered only after the first unless a flush or clear of
either port came after the first was handed or its packet began before such
a break. The proof (``make formal``) is bounded at 89 cycles from reset and
took 38 minutes on a machine loaded about six times over its cores. The
first session is up from about cycle 64, and in a run with the flush timer
at 2 the first beat was delivered at cycle 81, so the bound covers the first
frames of one session with line faults and a clear of either port, but not
a completed replay or a second session. That every beat is delivered is left to the
unit testbench and to the model of section 10.

The proof runs with ``NKR_LINK_FLUSH_CYC`` at 3, the least value that
section 12.2 allows. With 2, a value that the staging queue refuses at
elaboration, the proof found a frame whose only payload beat was flipped on
the line accepted as good, because its header carried the CRC of the frame
without that beat.

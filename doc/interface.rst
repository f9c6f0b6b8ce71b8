Tiaki-TRG interface specification
=================================

Tiaki-TRG is an anticoincidence trigger for a space gamma-ray telescope. It
conditions 192 discriminator readouts from 96 scintillator tiles, receives 16
front-end links from the tracker and calorimeter towers, runs a two-layer
spiking classifier, and makes one accept or reject decision for every event at
a fixed latency. Accepted events leave as messages on an AXI4-Stream port.
Configuration and housekeeping use an APB4 slave.

This document specifies everything that can be seen at the ports and in the
registers. The units behind them are described in the architecture document.
All numbers are given for the shipped build. The proof build has 2 tiles (4
readouts), 2 towers, 2 cores of 2 neurons, 2 output neurons and 2 engines.

Parameters
----------

================  =======  ======  ==========================================
Parameter         Shipped  Proof   Meaning
================  =======  ======  ==========================================
N_TILES           96       2       Scintillator tiles, two readouts each
N_TOWERS          16       2       Towers and front-end links
N_CORES           16       2       Layer-1 cores
N_NPC             8        2       Neurons per core
N_OUT             16       2       Output neurons
N_ENG             16       2       Trigger engines
FLIGHT_DEPTH      128      8       Entries of the trigger's in-flight queue
LATENCY_MIN       96       12      Lowest latency L the trigger is built for
LATENCY_MAX       255      20      Highest latency L the trigger is built for
================  =======  ======  ==========================================

Derived sizes: N_RO = 2 * N_TILES readouts, and N_SPK = N_TILES + 10 * N_TOWERS
spike inputs (256 in the shipped build).

The proof build keeps the shipped FLIGHT_DEPTH and latency range. Only the
trigger proofs set the proof values, together with a window W of 1 to 5. The
trigger needs LATENCY_MIN >= W + 7 for the longest window, and a FLIGHT_DEPTH
above (LATENCY_MAX - 5) / 2 rounded down, which is the most events that can be
in flight at W = 1 (125 at L = 255, and 7 at L = 20).

In the proof build, the shadow words and registers of the tiles, towers, cores,
output neurons and engines that it lacks are unmapped, and PATTERN_MASK, the
engine enables and the veto map hold N_TOWERS or N_ENG bits.

Ports
-----

=====================  ====  ===========  ==================================================
Port                   Dir   Width        Description
=====================  ====  ===========  ==================================================
clk                    in    1            Core clock, 96 MHz
rst_n                  in    1            Reset, active low, asynchronous to clk
readout_i              in    N_RO         Discriminator lines. Tile t is read by readout 2t (A) and 2t+1 (B)
link_data_i            in    8*N_TOWERS   One byte per cycle per link, link T in bits [8T+7:8T], synchronous to clk
pps_i                  in    1            Pulse per second, asynchronous
mission_time_i         in    32           Mission seconds, synchronous. Bits [20:0] are used
mission_time_valid_i   in    1            Strobe for mission_time_i
busy_i                 in    1            Data acquisition busy, asynchronous
s_apb_psel             in    1            APB4 select
s_apb_penable          in    1            APB4 enable
s_apb_pwrite           in    1            APB4 write
s_apb_paddr            in    16           APB4 byte address
s_apb_pwdata           in    32           APB4 write data
s_apb_pstrb            in    4            APB4 write strobes
s_apb_pprot            in    3            APB4 protection (ignored)
s_apb_prdata           out   32           APB4 read data
s_apb_pready           out   1            APB4 ready
s_apb_pslverr          out   1            APB4 error
trigger_accept_o       out   1            One-cycle accept strobe at t0 + L
m_axis_tvalid          out   1            Message stream valid
m_axis_tready          in    1            Message stream ready
m_axis_tdata           out   32           Message stream data
m_axis_tlast           out   1            Last word of a message
fault_irq_o            out   1            Fault interrupt, level
=====================  ====  ===========  ==================================================

Timing convention
-----------------

The block has one clock and one clock domain. Cycle n is the clock period that
begins with rising edge n. A value "during cycle n" is the value of a signal
between edges n and n+1. An input driven during cycle n is sampled at edge n+1.

``rst_n`` passes a two-flop synchronizer. Cycle 0 begins with the second rising
edge at which ``rst_n`` is sampled high, and every cycle number in this document
counts from there. The ELAPSED counter reads n during cycle n. ``rst_n`` must be
held low for at least four cycles. ``busy_i`` and ``pps_i`` read as low during
every cycle before cycle 0.

The time base is the low 16 bits of ELAPSED. Stamps such as t0 are time base
values, and all arithmetic on them is modulo 2^16.

Normal operation
----------------

An event is made of hits that pass the front end and reach the trigger window
logic. Every hit and frame arrives at a cycle fixed by the configuration alone.
The window logic opens a window at cycle t0 on the rising edge of an enabled
opener source. The window collects a condition summary over W cycles. At exactly
t0 + L the block decides the event, pulses ``trigger_accept_o`` if it is
accepted, and queues its message. Nothing in the main path ever stalls.

Input conditioner
~~~~~~~~~~~~~~~~~

Each readout r is synchronized, so its level is s(n) = readout_i[r] during cycle
n - 2.

The glitch filter has the readout's minimum width w (1 to 15) and holdoff h (0
to 63). With run(n) the count of consecutive cycles up to n - 1 in which s was
high (saturating at 15), and hold(n) the holdoff count:

- fire(n) = s(n) and run(n) + 1 = w and hold(n) = 0
- run(n+1) = s(n) ? min(run(n) + 1, 15) : 0
- hold(n+1) = fire(n) ? h : max(hold(n) - 1, 0)
- the readout pulse is p(n+1) = fire(n)

A line that goes high during cycle m and stays high for at least w cycles
gives one pulse, during cycle m + w + 2. A line stuck high gives one pulse, and
one more if a commit raises its width above the cycles it has been high and the
new width is reached outside the holdoff. A pulse that would fall inside the
holdoff is lost, and the line must go low before it can fire again.

Each tile merges its readouts A and B. In AND mode (the default), the tile hits
when both readouts pulse within the A/B window a (1 to 15 cycles). With
winX(n) a per-readout count and recent_X(n) = p_X(n) or winX(n) != 0:

- hit(n) = recent_A(n) and recent_B(n) and (p_A(n) or p_B(n))
- winX(n+1) = 0 if hit(n), else a - 1 if p_X(n), else max(winX(n) - 1, 0)

In OR mode, hit(n) = p_A(n) or p_B(n). A masked readout drops out, and its
A/B window count stays at zero, but its pulses still reach the health monitor. With one
readout masked, hit(n) is the pulse of the other one in either mode. A tile
with both readouts masked never hits and is unavailable. The tile hit is
registered, h(n+1) = hit(n), and so is the unavailable flag.

A commit changes the widths, holdoffs and overrides of TILE_RO[t] and the A/B
window and OR mode of MERGE from the cycle in which their word reads new (see
Sequence timing).

Link frames
~~~~~~~~~~~

Each link carries 8-byte frames, one every 8 cycles.

====  ========================================================================
Byte  Content
====  ========================================================================
0     Sync byte 0xBC
1     Sequence number [7:4], front-end flags [3:0]
2     Tracker x-view layer hits, bit i is layer i
3     Tracker y-view layer hits, bit i is layer i
4     Calorimeter low-energy sum, unsigned
5     Calorimeter high-energy sum, unsigned
6     Reserved, zero
7     CRC-8 over bytes 1 to 6: polynomial 0x07, initial value 0, no reflection, no final XOR
====  ========================================================================

Front-end flag 0 (FE_ERROR) marks the frame's data as unusable, so its tower
reads unknown for that frame period. Flags 3 to 1 are only reported in the link
status register. The sequence number advances by one, modulo 16, every frame.

Frame F is the frame whose sync byte is on ``link_data_i`` during cycle F. A
frame is good when its sync byte is 0xBC and its CRC matches.

The receiver hunts at all eight byte alignments in parallel. It locks when two
consecutive good frames at one alignment carry consecutive sequence numbers. In
lock it expects the next frame 8 cycles after the last one, with the expected
sequence number. A frame with a good sync byte and CRC sets the expected number
to its own number plus one, and after any other frame the expected number
advances by one. A frame in lock that has a bad sync byte, a bad CRC or an
unexpected sequence number is discarded. Four consecutive discarded frames drop
lock, and the hunt starts with the frame after the fourth discarded one. A link
whose lock was lost relocks within 32 cycles of the start of the first clean
frame that begins after the loss. A byte slip while locked is therefore
recovered within 42 cycles of the first frame at the new alignment.

The tower state of link T is what the rest of the block sees of the tower. It
changes at cycle F + 10 for each frame slot F in lock:

- a good frame with FE_ERROR clear: known, with the frame's x, y and both sums
- a discarded frame, or a good one with FE_ERROR set: unknown, all primitives zero

The frame that completes lock updates the state. From the cycle at which the
fourth discarded frame updates it, and for as long as the link is out of lock,
the tower is unknown. The first good frame of a hunt does not update the state.

The receiver counts CRC errors (good sync, bad CRC), sync errors (bad sync
byte), sequence errors (good sync and CRC, unexpected sequence) and lock losses,
only while in lock. The counters change with the tower state at F + 10. These
16-bit counters wrap and are cleared by the link group's local reset. They are
triplicated, so a single upset changes no count. The
front-end flags in LINK_STATE are those of the last accepted frame.

After a local reset of the link group, a frame counts only if its sync byte
arrives after the reset ends. While the group settles the receivers hunt, lock
and count, but every state update reads unknown, so a tower stays unknown until
its first frame slot after the settle ends.

Alignment and coincidence
~~~~~~~~~~~~~~~~~~~~~~~~~

Each tile and each tower has a delay d of 0 to 48 cycles. With h(n) the tile
hit and T(n) the tower state, the delayed signals are hd(n) = h(n - d) and
Td(n) = T(n - d). The tile unavailable flag follows the tile delay.

Delayed signals are stretched, registered, by their windows (1 to 32 cycles):
for a stretch S, x_s(n+1) = OR of x_d(n - j) for j = 0 to S - 1. Tiles and their
unavailable flags use the ACD stretch. Tracker x and y layer bits use the
tracker stretch. The calorimeter flags use the calorimeter stretch, where the
low flag is "known and low sum >= low threshold" and the high flag is "known and
high sum >= high threshold", with the thresholds of the active mode. A tower's
unknown flag (not known) is stretched by the larger of the tracker and
calorimeter stretches.

The condition stage is registered again, c(n+1) = f(stretched signals at n):

- layer i of tower T is coincident when its stretched x and y bits are both set
- track[T] is set when three consecutive layers are coincident
- veto[T] is the OR of the stretched hits of every tile mapped to T by the veto map
- unknown_veto[T] is the OR of the stretched unavailable flags of those tiles
- cal_low[T], cal_high[T], unknown[T] and tile[t] pass through

So a tile that hits at h(n) is seen at the condition stage at n + d + 2, and a
tower frame F at F + 12 + d.

A flush, a local reset of the coincidence unit and the global reset clear the
delay lines and stretchers. For d > 0, a cycle at or before the clear then
reads as no hit, tile available and tower unknown with zero primitives. The
condition stage is not cleared, and only the flush clears the edge detectors.
Values changed by a commit apply from the cycle in which their word reads new
(see Sequence timing). While the coincidence unit is in local reset or
settling, every tower and veto reads unknown: an open window gets UNKNOWN_TOWER
and UNKNOWN_VETO and no TRACK_CLEAR, and no window opens.

Trigger window
~~~~~~~~~~~~~~

Opener sources are each tower's track, cal_low and cal_high, each tile, the
periodic pulse and the pattern match, enabled by class with the opener enables of
the active mode. Each source is edge-detected on its own: rise(n) = c(n) and not
c(n-1). A window opens at cycle t0 = n when an enabled source rises at n, no
window is open, n is not the re-arm cycle, and windows are not inhibited at n.
The window covers cycles t0 to t0 + W - 1. Cycle t0 + W is the re-arm cycle, so
the next window can open at t0 + W + 1 at the earliest. Edges inside a window,
in its re-arm cycle or while inhibited open nothing and are not remembered.

The periodic pulse is set at cycles f + k * P for k >= 1, where P is CAL_PERIOD
(0 disables it) and f is the flush cycle of the last host commit or safe load
(0 after reset). A mask-only sequence leaves the pulse's phase alone, so mask
updates never delay a periodic trigger. With
CAL_PERIOD = 1 the pulse is a constant level, whose only rise falls in the
settle time, so it opens no window. The pulse's count, its restart flags and
the decoded period are triplicated, so a single upset moves no pulse.
The pattern match is set while every tower in PATTERN_MASK has a track
(PATTERN_MASK != 0).

Over the window's cycles the condition summary ORs these bits:

===  ==================  =======================================================
Bit  Name                Set in a window cycle n when
===  ==================  =======================================================
0    TRACK               any tower has a track
1    TRACK_VETOED        a tower's track rises at n and its veto is set
2    TRACK_CLEAR         a tower's track rises at n, its veto is clear and its veto is not unknown
3    CAL_LOW             any cal_low
4    CAL_HIGH            any cal_high
5    TILE                any stretched tile hit
6    PERIODIC            the periodic pulse
7    PATTERN             the pattern match
8    UNKNOWN_TOWER       any tower unknown
9    UNKNOWN_VETO        a tower's track rises at n and its veto is unknown
10   FLYWHEEL            the time tag is flywheeling
11   SPIKE_OVERFLOW      neural flag, see below
12   WEIGHT_UNCORR       neural flag
13   CORE_INVALID        neural flag
14   NEURAL_HELD         neural flag
15   reserved            zero
===  ==================  =======================================================

Bits 8 to 14 are the degradation flags, flag i being summary bit 8 + i.

Front-end delay to t0
~~~~~~~~~~~~~~~~~~~~~

================================================  ================================
Opener                                            t0
================================================  ================================
Tile, OR mode or one readout live, rising at m    m + w + 5 + d_tile
Tile, AND mode, both rising at m                  m + max(w_A, w_B) + 5 + d_tile
Tower track or calorimeter flag of frame F        F + 12 + d_tower
================================================  ================================

In AND mode the pulses must be less than a cycles apart, so the widths of A and
B may differ by at most a - 1.

Spike encoder
~~~~~~~~~~~~~

The spike inputs are the aligned (delayed, not stretched) signals, indexed as:

=====================================  =======================================
Index                                  Input
=====================================  =======================================
t (0 to N_TILES - 1)                   hd of tile t
N_TILES + 8T + i                       delayed x and y of layer i of tower T, both set
N_TILES + 8 N_TOWERS + 2T              delayed low calorimeter flag of tower T
N_TILES + 8 N_TOWERS + 2T + 1          delayed high calorimeter flag of tower T
=====================================  =======================================

A spike input seen at cycle n reaches the window logic at cycle n + p, where
p = 2 is the spike offset. A hit is a rising edge of a spike input. Time is
divided into ticks of 16 cycles, tick k covering cycles 16k to 16k + 15 of the
time base. Each input keeps a pending count pc of at most 3. In every cycle n:

- a = pc(n) + hit(n)
- at the last cycle of a tick, the input spikes for that tick if a > 0, and a is then reduced by one
- if a > 3 the hit is dropped and counted as spike overflow, and a = 3
- pc(n+1) = a

The spike vector S(k) holds the spikes of tick k. A tick in which any hit is
dropped carries the SPIKE_OVERFLOW flag. The drops of cycle n leave the
three stages of the encoder's drop count in cycle n + 3 and are added to the
SPIKE_OVERFLOW register after that. In every cycle in which the neural path
is held, every pending count is cleared and hits are ignored (and not
counted). A tick that is held (see the spans below) has S(k) zero and carries
NEURAL_HELD. A commit flush clears the pending counts.

Neuron arithmetic
~~~~~~~~~~~~~~~~~

Layer 1 has N_CORES cores of N_NPC neurons. Core c has 64 axon rows. Row j
holds a source index src (0 to 255) and one 6-bit signed weight per neuron of
the core. For tick k the input of neuron i of core c is the sum of w[j][i] over
every row j with src < N_SPK and S(k)[src] set.

At the end of the tick each neuron with membrane v (16-bit signed, initially 0)
and refractory count rc (initially 0) is updated with the core's leak shift k
(0 to 15), threshold, reset value and refractory period:

- t = v - (v >>> k) + I, computed without overflow
- v' = t clamped to -32768 to 32767
- if rc > 0: rc = rc - 1, v = reset value, no spike
- else if v' >= threshold (signed): spike, v = reset value, rc = refractory period
- else v = v'

The layer-1 spike vector of tick k has N_CORES * N_NPC bits, neuron i of core c
at bit c * N_NPC + i.

Layer 2 has N_OUT output neurons with the same arithmetic and one parameter set.
Output neuron n has a weight w2[n][c][i] from every layer-1 neuron, stored in
row c of its own memory. Its input for tick k is the sum of w2[n][c][i] over the
layer-1 neurons that spiked in tick k. The output of tick k is the N_OUT output
spikes and four flags:

==================  ===========================================================
Flag                Set when
==================  ===========================================================
SPIKE_OVERFLOW      the encoder dropped a hit in tick k
WEIGHT_UNCORR       a weight row read for tick k had an uncorrectable error
CORE_INVALID        a core or output neuron was invalid while tick k was computed
NEURAL_HELD         the neural path was held for tick k, or a neural unit was in local reset or settling
==================  ===========================================================

A row with an uncorrectable error contributes nothing to the sums. Its core
(or output neuron) is invalid until the host rewrites that row. While the
neural path is held, every membrane and refractory count is cleared, and the
outputs are zero. A commit flush clears them too, and holds the ticks that are
in flight (see below).

The output of tick k is available to the decision at cycle 16k + 60. The first
output after reset is that of tick 0, at cycle 60.

The neural path is held in cycle c when CTRL.NN_HOLD is set in c or the
active mode's NEURAL_RUN bit is clear in c. A CTRL write whose access cycle is
a changes NN_HOLD from cycle a + 1. Tick k is held when, in any one cycle of
the span of a unit, the path is held or that unit is in local reset or
settling:

==========  ==========================
Unit        Cycles that hold tick k
==========  ==========================
Encoder     16k to 16k + 15
Layer 1     16k + 18 to 16k + 37
Layer 2     16k + 38 to 16k + 57
==========  ==========================

One held cycle anywhere in these spans is enough to hold the tick. A hold in
cycles 16k + 16 and 16k + 17 alone does not hold tick k, because they fall in
the spans of ticks k - 2, k - 1 and k + 1, which it holds. In every cycle in which the encoder is
held, its pending counts are cleared and hits are ignored. A held tick gives
zero spikes and clears the membranes and refractory counts at its update. Its
other flags are set as for any tick.

A commit flush at cycle f clears every membrane and refractory count, and holds
every tick whose input was complete before f and whose update is not before f.
In layer 1 these are the ticks k with 16k + 16 <= f <= 16k + 37. In layer 2
they are the ticks k with 16k + 16 <= f <= 16k + 57, whose outputs are handed
over at the cycles f + 3 to f + 44, so every output in that range is zero with
NEURAL_HELD. With f = 16m + q (0 <= q <= 15) the held ticks are:

=========  ===================  ========================
q          Layer-1 ticks        Layer-2 ticks
=========  ===================  ========================
0 to 5     m - 2 and m - 1      m - 3, m - 2 and m - 1
6 to 9     m - 1                m - 3, m - 2 and m - 1
10 to 15   m - 1                m - 2 and m - 1
=========  ===================  ========================

In the encoder, the flush cycle clears every pending count and ignores its
hits without counting them, and if f is the last cycle of a tick, that tick
has no spikes. The encoder does not flag a tick for a flush. So tick m and
every later tick is built from hits after f only, and starts from membranes as
after reset. The window of an event that opens at f + 129 or later holds only
such ticks, and the held ticks lie in the window of no event.

Weight rows
~~~~~~~~~~~

A weight row is 56 data bits, stored with 7 SEC-DED check bits:

==============  ===================================================================
Bits            Content
==============  ===================================================================
[7:0]           Source index (layer 1). Unused in layer 2, stored as written
[8+6i+5:8+6i]   Weight of neuron i of the core (layer 1), or from neuron i of core c (layer 2, row c)
==============  ===================================================================

Layer-1 rows are 0 to 63. Layer-2 rows are 0 to N_CORES - 1. After reset every
row is written as zero during cycles 1 to 20, so all weights read zero until
the host writes them.

Each row has one slot in every tick, in which its memory either reads it for
the computation or writes it. The slot of layer-1 row j is at tick phase
j div 4, and that of layer-2 row r at phase (4 + r) mod 16. For tick k,
layer-1 row j is read in cycle 16(k + 1) + j div 4, and layer-2 row r in cycle
16(k + 2) + 4 + r. A host write or a write-back takes the place of the read in
its slot, and the tick read in that slot computes with the row as written.

A single-bit error in a stored row is corrected as it is read, so the
computation is unaffected, and the corrected row is written back in its slot of
the next tick. Each weight memory writes back at most one corrected row per
tick. Another corrected row of the same memory is corrected again when it is
read and written back in a later tick. A correction is counted when its
write-back is done.

A double-bit error makes the row uncorrectable. Every read that finds it so
leaves the row out of the sums of its tick, and the row is never written back.
The first such read, in cycle n, marks the row. The mark makes its core (or
output neuron) invalid from cycle n + 4 to cycle w - 1, where w is the cycle
in which the host writes the row. Each newly marked row is counted once. The
marking read raises WEIGHT_ECC of its layer in cycle n + 5, so with the fault
log free the entry is written in cycle n + 6. Rows of one layer newly marked
in the same cycle raise one fault between them, and WEIGHT_ECC faults raised
in one cycle with faults of the other layer or of other sources are logged in
the order given under Watchdog and faults.

Let k be the tick of the marking read, t the first tick whose read of the row
is in cycle w or later, and p the position of the row in the schedule (j div 4
for layer-1 row j, r for layer-2 row r). The row then affects the output of
each tick as follows:

===========  ===============  =============  =============
Ticks        Row in the sums  WEIGHT_UNCORR  CORE_INVALID
===========  ===============  =============  =============
k - 1        As stored        Clear          Set if p <= 1
k to t - 1   Left out         Set            Set
t and later  As rewritten     Clear          Clear
===========  ===============  =============  =============

Tick k - 1 carries CORE_INVALID for layer-1 rows 0 to 7 and layer-2 rows 0
and 1, because their mark is made before the update of that tick, in cycle
16k + 21 for layer 1 and 16k + 41 for layer 2. The flags of a tick are the OR
of both layers and of every marked row. Held ticks follow the same table,
because the rows are read whether or not the path is held, and carry
NEURAL_HELD besides. A held tick t - 1 therefore carries WEIGHT_UNCORR and
CORE_INVALID with NEURAL_HELD, and the row sets neither flag in tick t.

The control of the neural path is triplicated: the host port of each layer
with its request and target, the address and write enable of every weight
memory, the slot of its pending write-back, the tick sequencers and schedules
of the spike encoder and both layers, the per-tick flags and the error counts.
A single upset in any of them is corrected in the next cycle and changes no
row, spike, flag or count. The write data of the host port, the
memory write word and the pending write-back are held as SEC-DED words, so an
upset in one of them is stored as a single-bit error of that row, which is
corrected when the row is read, written back and counted as a correction. An
upset in the register that takes a row from its memory is handled the same
way. The read data and read status registers of each host port are
triplicated, so an upset in them changes no read. The membranes, refractory
counts and invalid flags are triplicated, and so are the registers that
compute each update (the leak shift copy, the shifted membrane, the leak term
and the sum of each neuron, its tick accumulator and the pair sums of the
gated weights of each output neuron), the copies of the reset value and
refractory count of each core and output neuron, the threshold copy of each
core, the pending counts of the
spike encoder and the three stages of its drop count. A single upset in any of
them is corrected at the next clock edge, changes no spike, flag or count, and
is counted once in UPSET_COUNT of its unit. The spike inputs and spike
vectors, the gated weights of layer 1, the decoded rows and the threshold copy
of each output neuron are not protected, so an upset in one of them
can change the spikes of the following ticks without a flag.

Decision
~~~~~~~~

When its window closes the event waits for its decision at t0 + L, where L is
LATENCY (96 to 255). Its neural vector and neural flags are the OR of the
outputs of every tick k with 16k + 15 >= t0 - 2 and 16k <= t0 + W - 1, that is
the ticks that overlap cycles t0 - p to t0 + W - 1. The trigger records every
tick output at cycle 16k + 60 whether or not it is in local reset, and keeps
the record through the reset, so an event decided after the settle time sees
its whole neural vector and its neural flags.

The condition vector C has the summary in bits [15:0] and the neural vector in
bits [31:16]. Engine e fires when it is enabled in the active mode, every bit of
its REQUIRE mask is set in C, and no bit of its FORBID mask is set. Engine
enables, prescalers, calorimeter thresholds, opener enables, deadtime and the
neural path run bit are per mode.

The decision takes exactly one of five classes, checked in this order:

================  ============================================================
Class             When
================  ============================================================
DEAD              the event is DEAD by the rule of the deadtime section, or its in-flight entry is uncorrectable
NO_ENGINE         no engine fires
PRESCALED         engines fire, but none passes its prescaler
POLICY_VETO       an engine passes, and a degradation flag whose POLICY bit is set is set
ACCEPTED          otherwise
================  ============================================================

Each engine has a prescale count that starts at 0. In a decision that is not
DEAD, every fired engine passes if its count is 0, and its count then becomes
0 if it is at least N (the engine's PRESCALE value in the active mode) and
count + 1 otherwise. So an engine accepts one in N + 1 of its fired events. A
DEAD decision counts no engine and steps no prescaler.

``trigger_accept_o`` is high during cycle t0 + L exactly when the event is
ACCEPTED. The event's message is then queued.

A tick whose layer-2 output did not arrive at cycle 16k + 60, or that lies
before cycle 0, reads as zero spikes with NEURAL_HELD.

An in-flight event whose stored entry has an uncorrectable error (two upsets in
one entry) leaves the queue in the cycle it reaches the head, and is decided
early. Events reach the head in the order of their windows. Event i reaches it
at cycle h = max(t0 + W + 3, D' - 2), where D' is the decision cycle of the
event ahead of it in the queue (take D' as minus infinity if there is none). Its
decision falls at cycle h + 4, which is never later than t0 + L. The decision
is DEAD and is counted in CLASS_DEAD. It counts no engine, steps no prescaler,
sends no message and starts no accept deadtime, and a FLIGHT_ECC fault of unit
TRIGGER is logged for it. The events behind it are still decided at their own
t0 + L.

The queue entries, the register that writes them and the register that holds
the head word are SEC-DED code words, and a single-bit error in one of them is
corrected as the entry is read. An entry that leaves the queue with a corrected
single-bit error counts one in FLIGHT_ECC_COUNT. The queue pointers and level, the copies of the
time base and of the head t0, the flag that takes the head out of the queue,
every decision stage with its uncorrectable flag, the record of tick outputs,
the deadtime control, and the decision, engine and accepted-event outputs are
triplicated. A single upset in any of them changes no decision, flag, count or
message. ``busy_i`` passes three two-flop synchronizers behind a bitwise vote,
so an upset in one of their flops changes no busy cycle.

Deadtime
~~~~~~~~

A cycle n is dead when any of these holds, and live otherwise:

- busy: busy_i was high during cycle n - 3 (two synchronizer flops and one register)
- the accept deadtime runs: an accept at cycle a makes cycles a + 1 to a + D dead, D being DEADTIME of the active mode
- the message queue has no free slot at n (see event output)
- windows are inhibited by a commit
- the conditioner, link group, coincidence unit or trigger unit is in local reset or settling
- the event output unit is in local reset or settling

An event is DEAD when cycle t0 + L is dead by busy, the accept deadtime or the
message queue, or when the trigger or event output unit is in local reset or
settling during cycle t0 + L - 1. This holds for an event in flight during a
local reset as for any other, and an event in flight that is not dead by this
rule is decided normally. Window inhibition alone does not make an event DEAD.

LIVE, DEAD and ELAPSED all advance at the end of every cycle, so LIVE + DEAD =
ELAPSED holds exactly at every cycle.

Time tag
~~~~~~~~

The time tag is 48 bits: mission seconds [20:0] in bits [47:27] and the cycle
count within the second in bits [26:0]. With N = TIME_NOMINAL, T =
TIME_TOLERANCE, e(n) a rising edge of the synchronized ``pps_i`` (``pps_i`` low
during n - 3 and high during n - 2) and c = cyc(n) + 1, the time tag moves from
cycle n to n + 1 as follows.

Locked (not flywheeling):

- e(n) and c >= N - T: the second restarts, cyc = 0, sec = pending mission time if one is held, else sec + 1
- e(n) otherwise: the pulse is early, ignored, and counted; cyc = c
- no edge and c > N + T: the block starts to flywheel, cyc = c - N, sec = sec + 1
- otherwise cyc = c

Flywheeling:

- cyc counts to N - 1 and wraps to 0, incrementing sec. A count at or above N - 1 wraps in the next cycle
- the spacing of each edge from the previous edge seen while flywheeling is measured in cycles
- an edge whose spacing lies in N - T to N + T re-acquires: cyc = 0, sec = pending mission time if held, else sec + 1 if c >= N >> 1 and sec otherwise; flywheeling stops and the phase step is counted
- other edges only start a new spacing

A ``mission_time_valid_i`` strobe during cycle n holds mission_time_i[20:0] as
the pending mission time from n + 1 on. The pending value is used and cleared by
the next second restart caused by a PPS edge. If a strobe and that restart fall
in one cycle, the restart uses the older value and the new one stays pending.
A new TIME_NOMINAL or TIME_TOLERANCE is used by the time tag from the third
cycle after the active set changes. After reset the time tag is 0 and the block
is locked. Events carry FLYWHEEL
when the time tag flywheels during their window.

Event output
~~~~~~~~~~~~

Every ACCEPTED event produces one message of eight 32-bit words. The message
holds the values of its decision cycle t0 + L.

====  ========  ===============================================================
Word  Name      Content
====  ========  ===============================================================
0     HEADER    [31:24] 0xE5, [23:20] version 1, [15:8] word count 8, [1] RETRY, other bits zero
1     EVENT     Event number: the number of events accepted before this one
2     TIME_HI   [15:0] time tag [47:32], other bits zero
3     TIME_LO   Time tag [31:0]
4     ENGINES   [15:0] fired engines, [31:16] passed engines
5     NEURAL    [15:0] neural vector, [31:16] condition summary
6     CONFIG    [7:0] latency L, [9:8] active mode, [31] QUEUE_UNCORR, other bits zero
7     CRC       CRC-32 of words 0 to 6
====  ========  ===============================================================

The CRC is the common CRC-32 (reflected polynomial 0x04C11DB7, initial value
0xFFFFFFFF, final XOR 0xFFFFFFFF, as in zlib) over the words' bytes in order,
least significant byte of each word first. TLAST is set on word 7 only. In a build with fewer than 16 engines or output
neurons, the unused upper bits of the ENGINES and NEURAL fields are zero.
Messages leave in decision order. With a the accept cycle of a message and h
the cycle of the TLAST handshake of the message before it, word 0 is driven
with TVALID high from cycle max(a + 2, h + 2), and every later word from the
cycle after the handshake of the word before it. With TREADY held high a
message therefore takes eight consecutive cycles, and back-to-back messages
have one idle cycle between them.

The message queue has four slots. A message occupies its slot from cycle a + 1
after its accept at cycle a, up to and including the cycle of its TLAST
handshake. The queue has no free slot at cycle n when four are occupied.
``m_axis_tvalid`` never falls, and TDATA and TLAST never change, before the
handshake.

Words 1 to 6 of a queued message are stored as SEC-DED code words of 32 data
bits each, and every word is decoded as it is loaded into the output register.
A single-bit error is corrected, so the word is sent as accepted, and it counts
one in QUEUE_ECC_COUNT. The stored word keeps its error until the slot takes a
new message, so a message resent with RETRY counts it again.
A word that is uncorrectable when it is loaded is sent with the bits that the
decoder returns, and QUEUE_UNCORR (CONFIG bit 31) is set in that message. A message
resent with RETRY is decoded again. The CRC word covers the words as sent, the
flag included. The word's value in a flagged message is undefined, except that
the fixed zero bits of TIME_HI and CONFIG stay zero. QUEUE_UNCORR raises no
fault and changes no count.

The queue pointers and occupancy, the output register with its flags, the word
index, the running CRC and the QUEUE_UNCORR state of the message being sent are
triplicated, so a single upset in them changes no message.

Configuration
~~~~~~~~~~~~~

The configuration has a shadow set, written and read over APB, and an active
set that the logic uses. The shadow set is SEC-DED protected and the active set
is triplicated. Writing 1 to CTRL.COMMIT requests a host commit. The commit
engine runs one sequence at a time:

1. Check (host commits only). Every shadow word is read and range-checked. A word out of range, or an uncorrectable shadow word, refuses the host part: STATUS.COMMIT_REFUSED is set with the word index, and the active set keeps its values. The check does not inhibit windows.
2. Inhibit. No window opens from here to the end of the settle time.
3. Drain. The engine waits until no window is open and every event already opened has been decided.
4. Copy. The shadow set is copied into the active set, or the built-in set in safe mode. A pending auto-mask update is applied.
5. Flush. For one cycle f the delay lines, stretchers, window edge detectors, A/B window counts, spike queue, membranes and refractory counts are cleared. The periodic pulse restarts at the flush of a host or safe sequence only.
6. Settle. Windows stay inhibited to cycle f + 128 inclusive. A window can open at f + 129.

COMMIT_TIME holds ELAPSED[31:0] of cycle f. Events that opened before the
inhibit are decided normally with the old set, so no event ever sees two
configurations.

Sequence timing
^^^^^^^^^^^^^^^

Every step has a fixed length except the drain, whose end follows from the
events in flight, so the whole sequence can be predicted from its request
cycle r. The request cycle of each kind is:

==========  ===================================================================
Request     Cycle r
==========  ===================================================================
Host        the access cycle of the write that sets CTRL.COMMIT
Mask        the cycle in which ``mask_request`` rises, which is a cycle with ELAPSED mod 256 = 0 that follows a sweep end at which the staged and active auto-masks differ (see health monitor)
Safe        the cycle in which the watchdog requests safe mode, which is the first reset cycle of the local reset that reaches WD_LIMIT, or the cycle after a CFG_ECC or CFG_CRC fault is raised
==========  ===================================================================

The engine takes a pending request at cycle s. When the engine is idle, s = r + 1.
When a sequence is running, the request waits, and s is the cycle after that
sequence's settle time ends (f + 129 of that sequence), or s + 455 of a refused
sequence that no mask request joined. When several requests
are pending at s, a safe request is taken first, then a host request, then a
mask request. A mask request that is pending at s joins a safe or host sequence.

The steps then take these cycles, with i the first inhibit cycle, d the last
drain cycle and f the flush cycle:

=============  ==========================================  ==========================================
Step           Host sequence                               Mask-only or safe sequence
=============  ==========================================  ==========================================
Check          s + 1 to s + 453 (453 cycles)               none
Inhibit        i = s + 454, two cycles                     i = s + 1, two cycles
Drain          i + 2 to d                                  i + 2 to d
Copy           d + 1 to d + 454 (454 cycles)               safe: d + 1 to d + 454, mask only: d + 1
Flush          f = d + 455                                 safe: f = d + 455, mask only: f = d + 2
Settle         f + 1 to f + 128                            f + 1 to f + 128
=============  ==========================================  ==========================================

The drain ends at d = max(i + 2, D + 1), where D is the latest decision cycle
t0 + L of the events whose window opened before i, and d = i + 2 when there is
none. An event counts from its opening cycle t0 to its decision cycle, so an
event that opens at i - 1 holds the drain until t0 + L + 1. The pending
auto-mask is applied at cycle d + 1, and the monitor sees the new active mask
from d + 2. A host or safe copy loads one active word a cycle, and word k reads
new from cycle d + 6 + k. COMMIT_COUNT reads new from d + 2 and COMMIT_TIME
from f + 1.

Windows are inhibited, and the cycles are dead, from i to f + 128 inclusive.
STATUS.COMMIT_BUSY is high from r + 1 to f + 128, and longer while another
request is pending.

A host commit copies the shadow set only. An auto-mask update from the health
monitor runs the same sequence without the check and copy of the shadow set,
and applies only the monitor's staged mask. A host commit request and a mask
update request pending together share one sequence, and a request that arrives
during a sequence waits for the next. A safe-mode request is served by the next
sequence before any pending host commit.

From the accepted write to CTRL.COMMIT until the copy ends, every APB access to
the shadow set (0x1000 to 0x16FF) is held with PREADY low, and completes after
the copy. So the commit applies exactly the shadow set as it was when the
commit was requested. The hold lasts from r + 1 to f - 1, and longer while
another host request is pending. A held access goes on in the first cycle
after the hold, as an access whose PENABLE cycle falls there: a write has
PREADY high one cycle later and a read four cycles later. An access held by a
sequence with flush f therefore completes with PREADY high in f + 1 (write) or
f + 4 (read).

After reset the configuration unit fills the shadow set with the reset values
(INIT, 455 cycles with STATUS.INIT_BUSY set). INIT holds every APB access
through cycle 455. A held access goes on in cycle 456, as an access whose
PENABLE cycle falls there, so a register access or a shadow write has PREADY
high in 457 and a shadow read in 460. The active set starts at the reset
values.

Refused commit
^^^^^^^^^^^^^^

A host commit refused by its check sets COMMIT_REFUSED at cycle s + 454 and
copies nothing. The shadow hold of a refused sequence ends with cycle s + 454,
whether or not a mask request joined it, so a held shadow access goes on in
s + 455. A held write then has PREADY low to s + 455 and high in s + 456, and a
held read has PREADY low to s + 458 and high in s + 459. If another host
request is pending, the hold goes on into that request's sequence instead.

If no mask request joined the refused sequence, s + 454 is its last cycle. No
window is inhibited, STATUS.COMMIT_BUSY is high from r + 1 to s + 454 (and
longer while another request is pending), and a waiting request is taken at
s + 455. A host request written during the check is such a waiting request.

If a mask request joined it, the sequence goes on as a mask-only sequence from
the inhibit at i = s + 454, with the drain, the mask applied at d + 1, the
flush f = d + 2 and the settle to f + 128. COMMIT_BUSY then stays high to
f + 128, and a waiting request is taken at f + 129, as for any sequence.

Safe load
^^^^^^^^^

A safe request is served by a safe sequence, ahead of any waiting host or mask
request. With the engine idle, s = r + 1. The inhibit starts at i = s + 1, the
drain ends at d as above, the built-in set is copied from d + 1 to d + 454, the
flush is f = d + 455 and windows open again from f + 129. STATUS.SAFE_MODE
reads 1 from cycle d + 2. A host commit that passes its check clears it from
its own d + 2.

SAFE_MODE is raised to the fault log in cycle d + 2 of a safe sequence that
starts with STATUS.SAFE_MODE at 0. A safe load in safe mode raises no
SAFE_MODE fault. The log order rule of the fault log then gives the cycle in
which the entry is written and its time tag.

Active set CRC
^^^^^^^^^^^^^^

CFG_CRC holds the CRC-32 (as for messages) of the active set, taken as the 448
shadow words in index order with reserved bits and unmapped words as zero. It
is computed from the active set as each copy loads it and reads the new value
from f + 1 (from cycle 455 after the global reset). The sweep recomputes it
continuously and reports a mismatch as a CFG_CRC fault.

The sweep reads one active word a cycle in index order, so a pass over the set
takes 448 cycles. It reads word k in every cycle n with (n - n0) mod 448 = k,
where n0 is cycle 0 after the global reset, or the first cycle after a local
reset of CFG. A pass is judged in the cycle after it reads word 447. It matches
when the CRC of the words as it read them equals CFG_CRC, and mismatches
otherwise. A pass that reads any word while the engine loads the active set
(cycles 0 to 454 after the global reset, and d + 1 to d + 454 of a host or
safe sequence) is not judged, and that copy clears a mismatch seen before it.
A local reset of CFG also clears it.

CFG_CRC is raised in cycle e + 2, where e is the cycle in which the second of
two mismatching passes in a row reads word 447. Passes that are not judged do
not break the row. After a CFG_CRC fault, no further one is raised until a pass
has matched or a local reset of CFG has ended. The safe sequence that follows
has its request at r = e + 3.

For example, when active word k changes in cycle c (an upset in all three
copies) and nothing else changes, the first mismatching pass is the first
judged pass that reads word k in cycle c or later. If that pass reads word 0
in cycle p, CFG_CRC is raised in p + 897 and the safe request is at p + 898.
After a copy, the first pass that can be judged reads word 0 in the first
cycle n at or after d + 455 with (n - n0) mod 448 = 0.

The copy CRC, the read-back word and the sweep's position are triplicated, so
a single upset in them never raises CFG_CRC.

The copy pipeline is triplicated as well: the shadow read word and its valid
flag, the index of the word being decoded, and the loaded word with its index
and load strobe. A single upset in any of them during a copy is voted out in
the cycle it happens and corrected in the next, so the active set is exact, the
sequence keeps its timing and no fault is raised. Because CFG_CRC is taken from
the read-back of the loaded words, a wrong word loaded by upsets in two copies
of one of these triplets in the same cycle is not seen by the sweep. This is
the residual limit of the copy.

The APB slave keeps its transfer state, its response flags, the captured
address, data and strobes of the access, and the row address and data of a
weight command in triplets. A single upset in them never starts a health or
weight request, changes a held write, ends an access early, or holds PREADY
beyond the bounds above.

The read path is triplicated too: PRDATA is driven by the vote of three
registers, and the last weight read (NN_RDATA_LO, NN_RDATA_HI, NN_WSTATUS), the
decode of the captured address and the corrected flag of each shadow read are
held in triplets. A single upset in them never returns a wrong read or steps
CFG_ECC. The range check of a host commit holds its earlier words (TIME_NOMINAL,
HM_HOT_ON, HM_DEAD_ON) and its per-word result in triplets, so a single upset
during the check never refuses a commit whose words are in range and never
passes a word that is out of range. The unit's own mismatch flag is a triplet
as well, and a disagreement of its copies counts in UPSET_COUNT like that of
any other triplet of the unit.

Shadow scrubber
^^^^^^^^^^^^^^^

The scrubber reads the shadow words in index order, 0 to 447 and around again,
and writes a word with a single-bit error back corrected. It uses only cycles in
which neither the commit engine nor the host uses the shadow RAM, so it never
delays a commit step or an APB access. It is stopped during INIT.

Word i is read in the first free cycle r at or after its due cycle c. Its
result is judged at r + 3. A word without error, an uncorrectable word and a
dropped result make the next word due at r + 4. A corrected word is written
back in the first free cycle w at or after r + 4, and the next word is due at
w + 1. Word 0 is due in the first cycle after INIT and in the first cycle after
a local reset of CFG.

With the RAM otherwise idle, a full sweep therefore takes 1792 cycles, plus
one cycle for each word written back. Every cycle in which the host or the
commit engine uses the RAM while the scrubber waits to read or to write delays
the sweep by one more cycle. A host commit check or copy uses 341 of its
cycles in this way.

Two upsets that hit one word at different times are both corrected when a
scrub visit falls between them. Two upsets in one word between two visits of
it, that is within one sweep period, make the word uncorrectable. This is the
residual limit of the shadow set. The scrubber does not write an uncorrectable
word back. It counts it in SHADOW_SCRUB[31:16] at every visit, sets STATUS[8],
and raises a CFG_ECC fault (unit CFG) at the first visit, which leads to a safe
load. It then raises no further CFG_ECC fault until the host writes the
reported word. A host commit refuses the word at its check until it is
rewritten.

SHADOW_SCRUB[15:0] counts the write-backs. Both halves wrap at 2^16, are kept
through a local reset of CFG, and are cleared by the global reset. Scrub reads
do not count in CFG_ECC, which counts host and commit reads only.

A scrub in progress yields to a commit. The commit engine takes every shadow
cycle it needs, and a scrub read or write-back waits for the next free cycle.
A scrub read already issued completes and is judged while the commit runs.
A pending write-back stays valid, because the host cannot write the shadow set
until the copy ends, and the check and copy read the corrected value of the
word whether the write-back lands before or after them.

A cross-word range check (TIME_TOLERANCE, HM_HOT_OFF, HM_DEAD_OFF) refuses the
later word, and COMMIT_REFUSED reports the first refused word. Unmapped
addresses in the shadow range are held like mapped ones during a commit, then
complete with PSLVERR. A mask request that is still raised when a sequence
ends starts the next one. COMMIT_BUSY also covers mask and safe sequences, and
safe loads count in neither half of COMMIT_COUNT. A mask update that joins a host
or safe sequence counts in COMMIT_COUNT[31:16]. INIT_BUSY lasts 455 cycles.

Modes
~~~~~

The mode selects the per-mode parameters.

============  =====  ==========================================================
Mode          Value  Use
============  =====  ==========================================================
SCIENCE       0      Normal observing
CALIBRATION   1      Periodic and pattern triggers
HIGH_RATE     2      South Atlantic Anomaly, raised thresholds, neural path held
BURST         3      Gamma-ray bursts, short deadtime
============  =====  ==========================================================

The neural path is held while the active mode's NEURAL_RUN bit is clear or
CTRL.NN_HOLD is set. CTRL.NN_HOLD acts at once, and its effect reaches events
through the NEURAL_HELD flag.

Health monitor
~~~~~~~~~~~~~~

The monitor visits readout r at every cycle n with n mod 256 = r. The 256
cycles between two visits of one readout form a sweep, and sweep k covers the
cycles with n div 256 = k. The visit at cycle v folds in the readout's pulses
of cycles v - 256 to v - 1 (a pulse is counted in the cycle of p). A window is
HM_WINDOW sweeps. A sweep counter that starts at 0 after reset ends a window at
every sweep in which it reaches HM_WINDOW - 1 or more, and then restarts. Each
sweep compares with the HM_WINDOW of the cycle just before it (n mod 256 =
255), so every visit of a sweep agrees on whether the sweep ends a window. A
commit that changes HM_WINDOW therefore takes effect from the first sweep that
starts after the new value is in the active set. Sweep 0 after a reset uses the
HM_WINDOW of the last reset cycle.

At each visit, with cnt the window count after adding the new pulses:

- if cnt >= HOT_ON the readout becomes hot
- at the last visit of a complete window: hot clears if cnt < HOT_OFF; dead sets if cnt < DEAD_ON, else clears if cnt >= DEAD_OFF
- at the last visit of an incomplete window, hot and dead keep their values
- at the last visit of every window, the window count is kept as the last count and restarts at 0, and the next window is complete
- the high time grows by 256 if none of the cycles since the last visit is a low cycle, and is 0 otherwise; stuck is set while the high time is at least HM_STUCK

So a readout whose count reaches exactly HOT_ON is hot.

A low cycle of a readout is a cycle n with s(n) = 0 and s(n - 1) = 0, so only a
low of at least two cycles restarts the high time. A single low cycle between
high ones, which one upset of the readout's synchronizer gives, leaves the high
time growing and a stuck readout stuck. Every cycle of a monitor reset, global
or local, counts as high for this rule, so the first cycle after a reset is
never a low cycle. Every cycle in which the input conditioner is in local reset
or settling counts as high as well, because its reset clears the
synchronizers. A conditioner reset therefore leaves a stuck readout stuck and
masked. A low in cycles v - 1 and v, with v a visit, makes v the low
cycle, and it restarts the high time at the next visit, not at v.

The staged auto-mask bit of a readout is set when auto-mask is enabled, its
override is AUTO, and it is hot, dead or stuck. Every change of a staged bit is
logged in the mask log with the time tag of its visit. At every sweep end
``mask_request`` is set if the staged and active masks differ and cleared if
they agree. The copy that applies the mask also clears it. The active auto-mask
changes only in a commit sequence.

The effective mask of a readout is set when its override is FORCE_OFF, or its
override is AUTO and its active auto-mask bit is set. A FORCE_ON readout is
never masked, and a readout whose override becomes FORCE_ON has its staged bit
cleared at its next visit.

The results of a visit at cycle v (flags, staged bit and HM_STATUS count) take
effect at cycle v + 3, and its mask log entry is written in v + 3. The visit
uses the override and HM_CTRL of cycle v and the thresholds and HM_STUCK of
cycle v + 2. The high time saturates at 0xFFFF00 and the pre-counters at 255
pulses per sweep.

Monitor resets
^^^^^^^^^^^^^^

After a reset of the monitor that ends at cycle s (the first cycle out of
reset), pulses count from s, the first visit is at s + 1, and the sweep in
which s falls is sweep 0. A visit at cycle v has no effect if any of the cycles
v - 1 to v + 2 is a reset cycle, and HM_STATUS reads wait until cycle s + 259.
The first visit of a readout after a reset is the one in cycles s + 1 to
s + 256.

After the global reset, flags, counts, last counts and high times start at 0,
the first visit never counts as a high sweep, and both masks are clear.

A local reset of the monitor clears the sweep pointer (it is reloaded from the
time base), the sweep counter, the pre-counters, the visit pipeline, an
outstanding HM_STATUS read and ``mask_request``. It keeps everything that the
auto-mask rests on, so no staged bit changes because of the reset:

- the hot, dead and stuck flags, and the staged and active auto-masks
- the last count and the high time of every readout in the rate memory
- the mask log, its entries and its dropped count

At the first visit of a readout after a local reset, with v its cycle, the
window count restarts with the pulses of cycles s to v - 1 and the window is
marked incomplete. The high time is kept unchanged if none of the cycles from s
to v - 1 is a low cycle, and is 0 otherwise. A reset's pulses and a
lost visit can therefore neither set dead nor clear hot, and a stuck readout
stays stuck. The staged bit of a masked readout stays set, and the request that
the reset cleared is raised again at the next sweep end if the staged and
active masks still differ. If the local reset starts before cycle g + 259,
with g the first cycle after the global reset, its first visits take the rate
words as after the global reset.

Upset protection
^^^^^^^^^^^^^^^^

The sweep pointer, the sweep counter, the pre-counters and level trackers, the
flags, the staged and active masks, the request and every stage of the visit
pipeline are triplicated, and a single upset in them is corrected by the vote.
Each readout has three words in the rate memory, each SEC-DED protected: the
window count with its incomplete mark, the last count, and the high time. The
codes of the count and the last count also cover the readout's index, which
they do not store. The high-time word stores the index and the parity of the
sweep that wrote it under its own code. A visit corrects a single-bit error and
writes the word back corrected. The words that RATE_ECC_COUNT counts are given
in Corrected memory errors. A word whose decoded index differs from the
visited readout was written to the wrong address and counts as uncorrectable,
and a high-time word that holds another readout's index makes all three words
of the record uncorrectable. A record whose sweep parity is not that of the previous sweep
was never rewritten, and all three of its words count as uncorrectable, except
at the first visit after a local reset, where a visit lost in the reset leaves
such a record. A visit that reads an uncorrectable word changes no flag through
it, raises no fault and logs nothing:

==========  ====================================================================
Word        Use at a visit that finds it uncorrectable
==========  ====================================================================
Count       the count restarts with the visit's pulses and the window is marked incomplete
Last count  taken as 0
High time   taken as 0xFFFF sweeps if the readout is stuck and 0 otherwise, then steps as usual
==========  ====================================================================

An HM_STATUS read of an uncorrectable last count returns its bits as read. The
first visits after the global reset ignore the words, because the memory is
not reset.

Watchdog and faults
~~~~~~~~~~~~~~~~~~~

Every watched unit beats at least once every 256 cycles from its own progress,
whatever its inputs. When a unit has not beaten for WD_TIMEOUT of its own
cycles, the watchdog holds it in local reset for 16 cycles and then lets it
settle for 128 cycles, and logs a WATCHDOG fault. Its timer restarts when the
settle ends.

===  ===========  ================================================================  ==============================================
ID   Unit         Beats when                                                        Legal waits
===  ===========  ================================================================  ==============================================
0    COND         Every 16 cycles, when the single token of its step ring reaches   None, as the ring steps whatever the readouts do
                  the last step. A ring with no token or with two never beats.
1    LINK         Every 8 cycles, when the byte-slot counters of all 16 receivers   A silent, unlocked or corrupt link (hunting)
                  wrap together. One receiver out of step stops the group.
2    HEALTH       Every 32 cycles (sweep phase 0 modulo 32), while the sweep        None, as the sweep runs whatever the pulses,
                  pointer is in step with the time base                             register reads and commits do
3    COINC        Every 16 cycles from its stamp counter, while the window          No opener edge, windows inhibited
                  control is legal. A re-arm cycle with cycles left is illegal.
4    SPIKE        Once a tick, at phase 15, while its tick sequencer is in step     Neural path held (NN_HOLD or HIGH_RATE mode),
                  with the time base                                                queue at saturation
5    L1           Once a tick, at its update phase, while its tick sequencer is     Neural path held, no spikes
                  in step with the time base
6    L2           Once a tick, at its update phase, while its tick sequencer is     Neural path held, waiting for a layer-1 tick
                  in step with the time base
7    TRIGGER      Every cycle in which the time base has moved on by one, no        No events, events waiting for t0 + L, busy
                  readable head of the in-flight queue is past its due cycle, and   held high for any time, a running accept
                  the accept deadtime count does not exceed the DEADTIME it was     deadtime
                  loaded with
8    CFG          Every cycle after one in which the scrubber and the APB           The scrubber waiting for a free shadow cycle or
                  slave are in legal states and the commit engine's step            the end of INIT, the APB slave waiting for the
                  count lies within the length of its step                          host, a held shadow access or a health or weight
                                                                                    answer, the commit engine idle or in the drain
9    EVT_OUT      Every cycle in which the message sequencer is legal: its word     An empty message queue, a word held while
                  index is zero between messages, and a CRC word in the output      TREADY is low for any time
                  register is marked TLAST
10   COUNT        Every cycle in which the time tag has stepped (its cycle field    No PPS, early or stray PPS pulses,
                  is one below the count it runs on) and the PPS spacing            flywheeling
                  measurement agrees with the lock state (clear while locked, at
                  least one once an edge was seen while flywheeling)
===  ===========  ================================================================  ==============================================

A unit beats from its own sequencer, so a unit whose control is stuck or
illegal stops beating even though its clock and inputs are fine. A sequencer
that is out of step or illegal stays so until the unit's local reset, which
reloads it (the tick sequencers and the health sweep from the time base). An
illegal window control opens no window and reads idle. While the tick sequencer
of SPIKE, L1 or L2 is out of step, every tick that the unit computes carries
NEURAL_HELD, and layer 2 still hands its output over at cycle 16k + 60.

TRIGGER, EVT_OUT and COUNT beat in every cycle of a legal state. One of them
that finds its state illegal holds the offending value instead of acting on
it, so it stays silent until the watchdog resets it. The held values are the
trigger's accept deadtime count (the trigger stays dead meanwhile), the output
sequencer's word index (no message is started meanwhile, and accepted messages
wait in the queue) and the PPS spacing measurement (no re-acquisition
meanwhile). The time tag and every count run on.

An illegal scrubber or APB state, or a commit step past its last, stops the
CFG heartbeat. The scrubber holds an illegal state until a local reset of CFG
clears it. The APB slave returns to idle from an illegal state by itself. The
commit engine is kept through a local reset, so a step past its last is
cleared by the step count itself, which wraps at 512 and then runs the step to
its end, or by the global reset.

===  ===========  =============================================================
ID   Unit         What a local reset clears
===  ===========  =============================================================
0    COND         Synchronizers, filters, merge and step ring; every tile reads unavailable until it settles
1    LINK         All 16 receivers and their counters; every tower reads unknown until it settles
2    HEALTH       Sweep pointer, sweep counter, pre-counters, visit pipeline and mask request; the flags, masks, rate memory and mask log are kept (see Monitor resets)
3    COINC        Delay lines, stretchers and an illegal window control; an open window closes on time, and every tower and tile reads unknown until it settles
4    SPIKE        Spike queue and tick sequencer; ticks carry NEURAL_HELD until it settles
5    L1           Membranes and layer-1 control with its tick sequencer; ticks carry NEURAL_HELD until it settles
6    L2           Membranes and layer-2 control with its tick sequencer; ticks carry NEURAL_HELD until it settles
7    TRIGGER      Engines, prescale use, busy and the running accept deadtime; the in-flight queue, its decision timer and the record of tick outputs are kept
8    CFG          The APB slave, the CRC sweep and the scrubber's position, with a pending write-back; the active set, the shadow set, the commit engine and the scrub counts are kept. PREADY stays low
9    EVT_OUT      The message sequencer; the message queue and the output register are kept, so a cut message is closed and sent again
10   COUNT        The PPS spacing measurement; every count, the time tag, the flywheel state and the pending mission time are kept. It inhibits no window. Accesses to the counter and engine pages (0x0100 to 0x02FF) complete with PSLVERR during the reset
===  ===========  =============================================================

While COUNT is in local reset, a PPS edge that arrives while the time tag
flywheels is not measured, so it neither re-acquires nor starts a spacing.
Edges while locked are handled as always. The counters count through the reset.

A local reset never touches a counter, the time tag, or the active
configuration.

With the last heartbeat of unit u at cycle b and its timeout T, the unit is in
local reset from b + T + 1 for 16 cycles, settles until b + T + 144, and its
timer restarts at b + T + 145. A new WD_TIMEOUT of 2 or more applies from the cycle after
it is written into the active set.

The fault log is a 32-entry FIFO of time tag, unit and cause. A fault that
finds it full is dropped and counted. A push and a pop in one cycle both take
effect. A fault raised in cycle n is written in cycle n + 1 at the earliest. A
WATCHDOG fault is raised in cycle b + T, the last cycle before its unit's local
reset, so with the log free its entry carries the first reset cycle. Faults
raised in one cycle are logged one per cycle, each with the time tag of the
cycle it is written, in this order: watchdog units 0 to 10, CFG_ECC,
CFG_CRC, WEIGHT_ECC of layer 1, WEIGHT_ECC of layer 2, FLIGHT_ECC and SAFE_MODE. A fault
raised while an earlier fault of the same source still waits is dropped and
counted. Both dropped counts saturate at 0xFFFF, and WD_RESETS wraps.
``fault_irq_o`` is high while IRQ_EN is set and the log holds an entry.

=====  ==============  =======================================================
Cause  Name            Raised by
=====  ==============  =======================================================
1      WATCHDOG        a heartbeat timeout (unit = the reset unit)
2      CFG_ECC         an uncorrectable shadow word (unit CFG)
3      CFG_CRC         an active set CRC mismatch (unit CFG)
4      WEIGHT_ECC      an uncorrectable weight row (unit L1 or L2)
5      SAFE_MODE       entry into safe mode (unit 15)
6      FLIGHT_ECC      an uncorrectable in-flight entry (unit TRIGGER)
=====  ==============  =======================================================

The block enters safe mode on WD_LIMIT local resets within one WD_WINDOW period
(WD_LIMIT 0 disables this), on a CFG_ECC fault or on a CFG_CRC fault. A reset
is counted in the period that contains the cycle before its first reset cycle,
and the count restarts after each safe-mode request.

The periods come from a free-running timer t. It reads 0 in the first cycle
after the global reset (ELAPSED = 0), and with W(n) the WD_WINDOW that the
active set holds in cycle n, it steps as t(n + 1) = 0 if t(n) + 1 >= W(n), and
t(n + 1) = t(n) + 1 otherwise. A period starts in every cycle with t = 0. While
WD_WINDOW stays at W, periods therefore start at every cycle with ELAPSED mod W
= 0. A value written into the active set in cycle c is used from cycle c + 1,
as for WD_TIMEOUT. A new value of at most t(c + 1) + 1 ends the running period
at cycle c + 1, and the next one starts at c + 2. A larger value lets the
running period go on to the new length. WD_WINDOW 0 or 1 starts a period in every
cycle. Local resets, safe mode and commits never restart the timer. SAFE_MODE is logged when safe mode is entered. Safe mode loads the built-in set, which is
the reset value of every field except the ground overrides, which keep their
active values. Only a host commit that passes its check leaves safe mode.

Event output reset
~~~~~~~~~~~~~~~~~~

The message queue, the output register and a flag that a message is in
progress are kept through a local reset of the event output unit. A word whose
TVALID is high when the reset starts keeps TVALID high until its handshake. If
a message was cut after k of its words were sent (0 < k < 8), the unit then sends
one closing word with TLAST, equal to the CRC-32 of the k words sent XOR
0xFFFFFFFF, and sends the whole message again with HEADER.RETRY set. A message
of which no word was sent when the reset starts is not cut, and is sent without
RETRY. The slot is
freed only by the TLAST handshake of the complete message.

A local reset that clears an illegal word index between messages cuts nothing.
The messages that waited in the queue meanwhile are sent in order, each from
its HEADER and without RETRY.

Global reset
~~~~~~~~~~~~

While the internal reset is asserted, PREADY and TVALID are low,
``trigger_accept_o`` and ``fault_irq_o`` are low, and every counter, the time
tag, the logs and the configuration return to their reset values.

Registers
---------

All registers are 32 bits at word-aligned byte addresses. The access cycle of a
transfer is the cycle before PREADY is high. A register access takes one wait
state, and accesses that touch memories or weights take more. Reads return the
values of the access cycle, and CNT_SNAP, the pops and CTRL.COMMIT act in it.
An access to an unmapped address, a write to a read-only register, a write with
PSTRB other than 0xF, or an access to a unit in local reset completes with
PSLVERR and changes nothing. Reserved bits read as zero and ignore writes.
Reading a write-only register returns zero. An APB read of an uncorrectable
shadow word returns the raw decoded data without PSLVERR, counts in
CFG_ECC[31:16], sets STATUS[8] and raises a CFG_ECC fault. A local reset of the
configuration unit keeps CTRL and the NN_* registers and withdraws an
outstanding health or weight request.

Control and status
~~~~~~~~~~~~~~~~~~

=======  ============  ====  ============================================================
Offset   Name          Acc   Fields
=======  ============  ====  ============================================================
0x0000   ID            RO    0x544B5452
0x0004   VERSION       RO    0x00010000
0x0008   CTRL          RW    [0] COMMIT (write 1 to request, reads 0), [1] NN_HOLD (reset 0), [8] IRQ_EN (reset 0)
0x000C   STATUS        RO    [0] COMMIT_BUSY, [1] COMMIT_REFUSED, [2] SAFE_MODE, [3] INIT_BUSY, [5:4] active mode, [6] FLYWHEEL, [7] neural path held, [8] shadow ECC error seen, [24:16] index of the last refused word
0x0010   COMMIT_TIME   RO    ELAPSED[31:0] at the flush cycle of the last sequence
0x0014   CFG_CRC       RO    CRC-32 of the active set
0x0018   COMMIT_COUNT  RO    [15:0] host commits applied, [31:16] mask updates applied
0x001C   CFG_ECC       RO    [15:0] corrected host and commit reads of the shadow set, [31:16] uncorrectable ones
0x0024   SHADOW_SCRUB  RO    [15:0] words written back by the scrubber, [31:16] scrub reads of uncorrectable words
0x0020   CNT_SNAP      WO    Any write captures ELAPSED, LIVE, DEAD and the time tag
=======  ============  ====  ============================================================

COMMIT_REFUSED is cleared by the next host commit that passes its check.

Counters
~~~~~~~~

Counters are triplicated and wrap. Reads are live except the snapshot group.

=======  ================  ====  ========================================================
Offset   Name              Acc   Content
=======  ================  ====  ========================================================
0x0100   EVENT_NUMBER      RO    Accepted events
0x0104   ELAPSED_LO        RO    Snapshot of ELAPSED [31:0]
0x0108   ELAPSED_HI        RO    Snapshot of ELAPSED [47:32]
0x010C   LIVE_LO           RO    Snapshot of LIVE [31:0]
0x0110   LIVE_HI           RO    Snapshot of LIVE [47:32]
0x0114   DEAD_LO           RO    Snapshot of DEAD [31:0]
0x0118   DEAD_HI           RO    Snapshot of DEAD [47:32]
0x011C   TIME_LO           RO    Snapshot of the time tag [31:0]
0x0120   TIME_HI           RO    Snapshot of the time tag [47:32]
0x0124   CLASS_ACCEPTED    RO    ACCEPTED decisions
0x0128   CLASS_NO_ENGINE   RO    NO_ENGINE decisions
0x012C   CLASS_PRESCALED   RO    PRESCALED decisions
0x0130   CLASS_DEAD        RO    DEAD decisions
0x0134   CLASS_POLICY      RO    POLICY_VETO decisions
0x0138   SPIKE_OVERFLOW    RO    Dropped spike hits
0x013C   PPS_STATUS        RO    [15:0] early pulses, [31:16] phase steps
0x0140   TMR_MISMATCH      RO    Cycles in which a triplet of COUNT disagreed, counted one cycle later
0x0200   ENG_FIRED[e]      RO    0x0200 + 4e: decisions in which engine e fired
0x0240   ENG_PASSED[e]     RO    0x0240 + 4e: decisions in which engine e passed
0x0280   PRESC_COUNT[e]    RO    0x0280 + 4e: [15:0] prescale count of engine e
=======  ================  ====  ========================================================

Link status
~~~~~~~~~~~

Link T uses offsets 0x0400 + 16T.

=======  ================  ====  ========================================================
Offset   Name              Acc   Content
=======  ================  ====  ========================================================
+0x0     LINK_STATE        RO    [0] locked, [1] tower known, [7:4] front-end flags of the last good frame
+0x4     LINK_CRC_SYNC     RO    [15:0] CRC errors, [31:16] sync errors
+0x8     LINK_SEQ          RO    [15:0] sequence errors
+0xC     LINK_LOCK_LOSS    RO    [15:0] lock losses
=======  ================  ====  ========================================================

Fault log and mask log
~~~~~~~~~~~~~~~~~~~~~~

=======  ===================  ====  ========================================================
Offset   Name                 Acc   Content
=======  ===================  ====  ========================================================
0x0500   FAULT_STATUS         RO    [5:0] entries held, [31:16] dropped faults
0x0504   FAULT_HEAD           RO    Oldest entry: [3:0] unit, [11:8] cause, [30] uncorrectable, [31] valid
0x0508   FAULT_TIME_LO        RO    Oldest entry time tag [31:0]
0x050C   FAULT_TIME_HI        RO    Oldest entry time tag [47:32]
0x0510   FAULT_POP            WO    Any write removes the oldest entry
0x0514   WD_RESETS            RO    [15:0] local resets issued
0x0518   QUEUE_ECC_COUNT      RO    [15:0] corrected message queue words (see Corrected memory errors)
0x051C   RATE_ECC_COUNT       RO    [15:0] corrected rate memory words
0x0520   FLIGHT_ECC_COUNT     RO    [15:0] corrected in-flight queue entries
0x0524   FAULT_ECC_COUNT      RO    [15:0] fault log entries corrected by the walk
0x0528   MASKLOG_ECC_COUNT    RO    [15:0] mask log entries corrected by the walk
0x0540   UPSET_COUNT[g]       RO    0x0540 + 4g: [15:0] cycles in which a triplicated register of group g disagreed
0x0600   MASKLOG_STATUS       RO    [5:0] entries held, [31:16] dropped entries
0x0604   MASKLOG_HEAD         RO    Oldest entry: [7:0] readout, [8] new staged bit, [9] hot, [10] dead, [11] stuck, [30] uncorrectable, [31] valid
0x0608   MASKLOG_TIME_LO      RO    Oldest entry time tag [31:0]
0x060C   MASKLOG_TIME_HI      RO    Oldest entry time tag [47:32]
0x0610   MASKLOG_POP          WO    Any write removes the oldest entry
=======  ===================  ====  ========================================================

With the fault log empty, FAULT_HEAD, FAULT_TIME_LO and FAULT_TIME_HI read zero.

Group g of UPSET_COUNT is watched unit g for g = 0 to 10, and group 11 is the
fault manager with its watchdog, the upset counts themselves and the counts of
corrected memory errors. An upset in
one copy of a triplicated register makes the copies disagree until the vote
refreshes that copy at the end of the cycle, so each corrected upset counts
one. A disagreement in cycle n is counted in the value read from cycle n + 2
on, and upsets of one group in one cycle count once. The counts are
triplicated, wrap at 2^16, are kept through local resets and are cleared by
the global reset. Corrected memory words are counted apart, in CFG_ECC,
SHADOW_SCRUB, NN_ECC_COUNT and the five counts of Corrected memory errors.
The mask log holds 32 entries and behaves as the fault log, and its head
registers likewise read zero while it is empty.

Every entry of both logs is stored with SEC-DED check bits over its time tag
and its other fields, and the head registers read the decoded entry. An entry
with a single-bit error reads corrected, with bit 30 of its head register
clear. An entry with an uncorrectable error reads with bit 30 set, and its
other fields then hold the stored bits without correction. Neither case raises
a fault, and a pop removes the entry as usual. The log pointers and levels are
triplicated.

Each log walks its 32 storage slots and writes corrected entries back, so that
an entry waiting for the ground is not lost to a second upset. The k-th entry
written into a log since the global reset (k = 0, 1, ...) is stored in slot
k mod 32. In every cycle n the walk reads slot n mod 32, where n counts from 0
in the first cycle after the global reset (ELAPSED = 0). The corrected word is
written back at the end of cycle n + 1 when all of these hold:

- the slot holds an entry of the log at the start of cycle n
- the stored word has a single-bit error
- no entry is written into the log in cycle n or in cycle n + 1

Each write-back counts one in FAULT_ECC_COUNT or MASKLOG_ECC_COUNT. An entry
written in cycle n or n + 1 takes the storage, and the walk then drops its
write-back and counts nothing, so the slot is checked again 32 cycles later. A
pop in cycle n or n + 1 stops neither the write-back nor its count, and a
popped slot then holds the corrected word until a later entry is written into
it. An uncorrectable entry is neither written back nor counted. While no entry
is written, every held entry is therefore checked once every 32 cycles. A push
that finds the log full and is dropped writes nothing, so it does not stop the
walk. The walk runs through local resets and is restarted only by the global
reset.

Corrected memory errors
~~~~~~~~~~~~~~~~~~~~~~~

The five registers below count the single-bit errors corrected in the SEC-DED
stores that are not counted elsewhere. With CFG_ECC, SHADOW_SCRUB and
NN_ECC_COUNT they give you the upset rate of every protected memory.

=======  ==================  ====  ======================================  =====
Offset   Name                Acc   Content                                 Reset
=======  ==================  ====  ======================================  =====
0x0518   QUEUE_ECC_COUNT     RO    [15:0] corrected message queue words    0
0x051C   RATE_ECC_COUNT      RO    [15:0] corrected rate memory words      0
0x0520   FLIGHT_ECC_COUNT    RO    [15:0] corrected in-flight entries      0
0x0524   FAULT_ECC_COUNT     RO    [15:0] fault log write-backs            0
0x0528   MASKLOG_ECC_COUNT   RO    [15:0] mask log write-backs             0
=======  ==================  ====  ======================================  =====

Each count is triplicated and wraps at 2^16. Bits [31:16] read zero. Reading a
count does not clear it, and a write to one completes with PSLVERR as for any
read-only register. The counts are cleared by the global reset and are kept
through every local reset, including that of the unit that holds the store. A
correction raises no fault and writes no log entry, and an uncorrectable word
is never counted here.

A correction in cycle c is counted in the value read from cycle c + 2 on, so a
read whose access cycle is c + 1 or earlier returns the value without it.
Corrections of one store in one cycle each count one. Only the rate memory can
have more than one, up to the three words of a visit. Cycle c is given below.

==================  ==============================================================  ===================================
Count               A correction is                                                 Cycle c
==================  ==============================================================  ===================================
QUEUE_ECC_COUNT     a word 1 to 6 of a message that decodes with a single-bit       the cycle before the word is first
                    error as it is loaded into the output register. Each load       on TDATA
                    counts, so a message resent with RETRY counts its words again
RATE_ECC_COUNT      a word of the visited record that decodes with a single-bit     v + 2, the write-back cycle of the
                    error, whether the visit uses its value or overwrites it (a     visit at cycle v
                    high time that a low cycle restarts, a last count at a window
                    end, the count word at the first visit after a local reset).
                    Words that count as uncorrectable (a wrong index, another
                    readout's record, a stale record) do not count. Nor do words
                    not yet written since the global reset, which the first
                    visits after it ignore, as do the first visits of a local
                    reset that starts before cycle g + 259 (Monitor resets), and
                    HM_STATUS reads. A visit that a monitor reset leaves without
                    effect counts nothing, and the word is counted at the next
                    visit that writes it back. Each single upset of a stored word
                    therefore counts once, at the write-back of the first visit
                    that reads it and takes effect
FLIGHT_ECC_COUNT    an entry that leaves the queue with a single-bit error, as it   t0 + L - 4
                    was stored in the cycle before it leaves. A flip of its
                    stored word counts whether it came while the entry waited
                    at the head or behind it, and an entry counts once
FAULT_ECC_COUNT     a write-back of the fault log walk                              n + 1, the write-back cycle
MASKLOG_ECC_COUNT   a write-back of the mask log walk                               n + 1, the write-back cycle
==================  ==============================================================  ===================================

Neural weights
~~~~~~~~~~~~~~

=======  ================  ====  ========================================================
Offset   Name              Acc   Content
=======  ================  ====  ========================================================
0x0700   NN_WADDR          RW    [5:0] row, [9:6] core (layer 1) or output neuron (layer 2), [10] layer
0x0704   NN_WDATA_LO       RW    Row data [31:0]
0x0708   NN_WDATA_HI       RW    [23:0] row data [55:32]
0x070C   NN_WCMD           WO    [0] write the row, [1] read the row
0x0710   NN_RDATA_LO       RO    Last read row [31:0], corrected
0x0714   NN_RDATA_HI       RO    [23:0] last read row [55:32]
0x0718   NN_WSTATUS        RO    [0] last read was corrected, [1] last read was uncorrectable
0x071C   NN_ECC_COUNT      RO    [15:0] corrected rows, [31:16] uncorrectable rows, both layers
0x0720   NN_INVALID        RO    [15:0] invalid cores, [31:16] invalid output neurons
=======  ================  ====  ========================================================

A write command writes its row in the first slot of the row (see Weight rows)
at least 4 cycles after its PENABLE cycle, with PREADY high in the next cycle.
It completes with PSLVERR and writes nothing unless the neural path is held. It
clears the row's uncorrectable mark. A read command reads the row in the first
slot at or after its PENABLE cycle, with PREADY high 5 cycles later. An
accepted command therefore takes 5 to 20 cycles. A command with both bits set,
a row outside the layer (64 rows in layer 1, N_CORES in layer 2), or a core or
output neuron that does not exist completes with PSLVERR. A refused command has
PREADY high in the cycle after its PENABLE cycle, or 4 cycles after it for a
write refused because the neural path is not held.

When NN_WSTATUS[1] reports an uncorrectable row, NN_RDATA_LO and NN_RDATA_HI
hold the data bits of the word as read after the decoder's attempt to correct
them, which can differ from the stored bits in one more bit. Their value is
therefore not specified, and you must not use it. A read-back counts nothing
and raises no fault of its own.

Both halves of NN_ECC_COUNT add the counts of the two layers and wrap at 2^16.
A read whose access cycle is at or after the cycle below returns the change,
and an earlier read returns the value without it:

=====================  ==============================================  ==========
Field                  Event                                           Read from
=====================  ==============================================  ==========
NN_ECC_COUNT[15:0]     Write-back of a corrected row in cycle c        c + 2
NN_ECC_COUNT[31:16]    Row marked by its read in cycle n               n + 6
NN_INVALID, set        Row marked by its read in cycle n               n + 5
NN_INVALID, cleared    Host write in cycle w of the last marked row    w + 1
                       of the core or output neuron
=====================  ==============================================  ==========

Health status
~~~~~~~~~~~~~

HM_STATUS[r] at 0x0800 + 4r (RO): [23:0] count of the last completed window,
[24] hot, [25] dead, [26] stuck, [27] active auto-mask, [28] effective mask.
Reads wait for the monitor's memory. PREADY is high at most N_RO + 8 cycles
after the PENABLE cycle (200 in the shipped build, 12 in the proof build).
After a monitor reset that ends at cycle s, it is high no earlier than s + 263,
and at most N_RO + 8 cycles after the PENABLE cycle or cycle s + 258,
whichever is later.

Configuration set
~~~~~~~~~~~~~~~~~

The shadow set spans 0x1000 to 0x16FF. Word index = (address - 0x1000) / 4.
Addresses in this range that are not listed are unmapped. Ranges are checked at
commit.

.. list-table::
   :header-rows: 1

   * - Offset
     - Fields
     - Reset
     - Range
   * - 0x1000 MODE
     - [1:0] mode
     - 0
     - any
   * - 0x1004 LATENCY
     - [7:0] L
     - 192
     - 96 to 255
   * - 0x1008 WINDOWS
     - [5:0] W, [13:8] ACD stretch, [21:16] tracker stretch, [29:24] cal stretch
     - 8, 4, 8, 8
     - 1 to 32 each
   * - 0x100C MERGE
     - [3:0] A/B window a, [8] OR mode
     - 4, 0
     - a 1 to 15
   * - 0x1010 POLICY
     - [6:0] veto bit per degradation flag
     - 0x02
     - any
   * - 0x1014 CAL_PERIOD
     - [23:0] periodic trigger period
     - 0
     - any
   * - 0x1018 PATTERN_MASK
     - [15:0] towers of the pattern trigger
     - 0
     - any
   * - 0x101C TIME_NOMINAL
     - [26:0] cycles per second
     - 96000000
     - 1024 or more
   * - 0x1020 TIME_TOLERANCE
     - [23:0] PPS tolerance in cycles
     - 4800
     - 4 x tolerance below nominal, and nominal + tolerance below 2^27
   * - 0x1024 HM_WINDOW
     - [15:0] rate window in sweeps
     - 4096
     - 16 or more
   * - 0x1028 HM_HOT_ON
     - [23:0]
     - 1000
     - any
   * - 0x102C HM_HOT_OFF
     - [23:0]
     - 500
     - at most HOT_ON
   * - 0x1030 HM_DEAD_ON
     - [23:0]
     - 0
     - any
   * - 0x1034 HM_DEAD_OFF
     - [23:0]
     - 0
     - at least DEAD_ON
   * - 0x1038 HM_STUCK
     - [23:0] high time in cycles
     - 9600
     - any
   * - 0x103C HM_CTRL
     - [0] auto-mask enable
     - 1
     - any
   * - 0x1040 WD_CTRL
     - [3:0] WD_LIMIT, [31:8] WD_WINDOW in cycles
     - 4, 0x100000
     - any
   * - 0x1100+8m MODE_CFG0[m]
     - [7:0] cal low threshold, [15:8] cal high threshold, [16] NEURAL_RUN, [29:24] opener enables
     - see below
     - any
   * - 0x1104+8m MODE_CFG1[m]
     - [15:0] engine enables, [31:16] DEADTIME
     - see below
     - any
   * - 0x1180+32m+4j PRESCALE
     - [15:0] engine 2j, [31:16] engine 2j+1, in mode m                      0
     - a
     - ny
   * - 0x1200+8e ENG_REQUIRE[e]
     - [31:0] REQUIRE mask over C
     - see below
     - any
   * - 0x1204+8e ENG_FORBID[e]
     - [31:0] FORBID mask over C
     - see below
     - any
   * - 0x1280+8c CORE_CFG0[c]
     - [15:0] threshold, [31:16] reset value, signed
     - 64, 0
     - any
   * - 0x1284+8c CORE_CFG1[c]
     - [3:0] leak shift, [11:8] refractory period
     - 3, 2
     - any
   * - 0x1300 L2_CFG0
     - as CORE_CFG0
     - 32, 0
     - any
   * - 0x1304 L2_CFG1
     - as CORE_CFG1
     - 3, 2
     - any
   * - 0x1340+4T TOWER_CFG[T]
     - [5:0] delay
     - 0
     - 0 to 48
   * - 0x1380+4u WD_TIMEOUT[u]
     - [15:0] timeout in cycles of unit u (u < 11)
     - 4096
     - 64 or more
   * - 0x1400+8t TILE_RO[t]
     - [3:0] width A, [9:4] holdoff A, [13:12] override A, [19:16] width B, [25:20] holdoff B, [29:28] override B
     - 2, 8, 0, 2, 8, 0
     - widths 1 to 15, override not 3
   * - 0x1404+8t TILE_MAP[t]
     - [5:0] delay, [31:16] veto map: towers this tile vetoes
     - 0, bit (t mod 16)
     - delay 0 to 48

Overrides are 0 AUTO, 1 FORCE_ON and 2 FORCE_OFF. Opener enable bits are 0
track, 1 cal low, 2 cal high, 3 tile, 4 periodic and 5 pattern.

Per-mode reset values:

===========  =========  ==========  ==========  =======  ========  ========
Mode         Cal low    Cal high    NEURAL_RUN  Openers  Engines   Deadtime
===========  =========  ==========  ==========  =======  ========  ========
SCIENCE      16         128         1           0x07     0x0007    96
CALIBRATION  16         128         0           0x31     0x0018    96
HIGH_RATE    48         192         0           0x05     0x0003    192
BURST        16         128         1           0x07     0x0007    48
===========  =========  ==========  ==========  =======  ========  ========

Engine reset values (all others zero):

======  ================================  ===========================
Engine  REQUIRE                           FORBID
======  ================================  ===========================
0       TRACK_CLEAR (0x00000004)          TRACK_VETOED (0x00000002)
1       CAL_HIGH (0x00000010)             0
2       neural 0 and TRACK (0x00010001)   TRACK_VETOED (0x00000002)
3       PERIODIC (0x00000040)             0
4       PATTERN (0x00000080)              0
======  ================================  ===========================

Requests that meet
------------------

==============================================  ============================================================
Case                                            Outcome
==============================================  ============================================================
Shadow access during a host commit              Held with PREADY low until the copy ends (s + 454 if refused), then completed
CTRL.COMMIT written during a sequence           Pending; served by the next sequence. Two writes make one commit
Host commit and mask update in one cycle        One sequence applies both
Safe-mode request during a sequence             The sequence completes; the safe load is the next sequence
Mask staged during a sequence                   Applied by the next sequence. A sequence that took a mask request at s applies the mask as staged at its copy
Counter read in a cycle that updates it         Returns the value before the update
Fault push and pop in one cycle                 Both take effect; a full log accepts the push
Mask log push and pop in one cycle              As the fault log
Log entry write and walk write-back, one cycle  The entry is written. The write-back is dropped and not counted, and the slot is checked again at its next visit
Log pop and walk write-back in one cycle        Order free. Both take effect and the write-back is counted
Correction count read at c + 1                  Returns the value without the correction of cycle c
Host weight write and scrub of one row          The host write is kept, the write-back is dropped
Host shadow write during a scrub of the word    From the scrub read r to the write-back w, the host write is kept and the write-back dropped. The word is judged again at its next visit
Shadow read set up before a scrub write-back    Returns the corrected word and counts in CFG_ECC, even where the write-back lands before its access cycle. The write-back still follows
Commit check or copy and scrub of one word      Order free. Both read the corrected value, so the check and the active set are unaffected
Host write, write-back and copy of one word     Cannot meet. The host write is held until the copy ends, and the write-back takes a free cycle of the copy
Local reset of CFG during a scrub               The result and any write-back are dropped, and the scrubber restarts at word 0
Uncorrectable word met by several readers       Each host read and commit check raises CFG_ECC, the scrubber only at its first visit
Host weight read of a row with a single error   Returns the corrected row with NN_WSTATUS[0] set. A read in the slot of the write-back returns the row as written, with NN_WSTATUS[0] clear
NN_HOLD cleared during a weight write           The accepted write completes
PPS restart and mission time strobe, one cycle  The restart uses the older pending value, the new one stays pending
Two events deciding in cycles two apart         Both decided; prescale counts seen by the second include the first
Access in the first cycle after a local reset   Served normally
==============================================  ============================================================

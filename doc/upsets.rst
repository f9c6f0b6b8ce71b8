Upset protection
================

Every flip-flop and memory word of the block falls in one of three groups.
Control state, counters, the active configuration and the decision path are
held in triplicated registers (``tk_tmr_reg``), whose copies are voted and
refreshed every cycle, so a single upset is corrected at the next clock edge
and counted in UPSET_COUNT of its unit group. The disagreements of every
triplet of a unit, those of the weight memories and host ports of the neuron
layers included, pass the same number of registers on their way to
UPSET_COUNT, so an upset is counted with the same delay whichever triplet it
hits. Stored data (weights, the shadow set, the rate memory, the in-flight
queue, the fault log, the mask log and the message queue) is held in SEC-DED
words, so a single upset is corrected when the word is read and counted where
the specification says. The remaining flops are unprotected, and the table
below lists them by group with the worst effect of one upset, found by reading
the RTL.

The release bar is that a single upset never hangs a port or the decision
path, never leaves a wrong weight, configuration word, mask, count or log entry
in place, and never raises a false fault. State that keeps acting past its
pipeline's depth (counts, period and high-time counters, pointers, membranes,
write-back and bypass registers) is therefore protected. Pass-through data may
stay plain where one upset acts as at most one false or lost hit or spike
within a bound of cycles, as a noise hit on a readout would. The table of
unprotected flops gives each group that bound and says whether the group
meets the bar. Every group that does not is listed in the known issues as
blocking the release.

Link error counts and periodic pulse
------------------------------------

These groups keep an error for far longer than their pipeline's depth, so they
are held in triplets of their own. Each counter steps from its voted value, and
the decoded period reloads from the active set in every cycle. A mismatch of
these triplets counts in the UPSET_COUNT group of its unit (LINK or COINC), as
that of the unit's other triplets does. The instances are given below by their
path under ``tk_top``.

======  ============================  ===================================================  ===========================================================
Unit    Group                         Instances                                            Residual limit
======  ============================  ===================================================  ===========================================================
LINK    CRC error count               ``g_link[*].u_link_rx.u_crc_count``                  Two upsets of one bit in two copies within one cycle leave
                                                                                           the count wrong until the link group is reset
LINK    Sync error count              ``g_link[*].u_link_rx.u_sync_count``                 As the CRC error count
LINK    Sequence error count          ``g_link[*].u_link_rx.u_seq_count``                  As the CRC error count
LINK    Lock-loss count               ``g_link[*].u_link_rx.u_loss_count``                 As the CRC error count
COINC   Periodic pulse count          ``u_coinc.u_cond.u_pulse_count``                     Two upsets of one bit in two copies within one cycle shift
                                                                                           every later pulse until the next host commit or safe load
COINC   Restart and pulse flags       ``u_coinc.u_cond.u_pulse_flags``                     As the periodic pulse count
COINC   Decoded period                ``u_coinc.u_cond.u_period``                          As the periodic pulse count, but only if the two upsets
                                                                                           fall in a cycle that reloads the count, because the period
                                                                                           reloads from the active set in the next cycle
======  ============================  ===================================================  ===========================================================

The triplets, together with the last-level bit that each readout's level tracker
in the health monitor keeps for the stuck rule, add these registers. The figures
are from the unit synthesis that ``make unit-sizes`` runs, here on these three
units alone at full size, before and after the change.

=============  ====================  ===================  ===============  ===============
Unit           Registers before      Registers after      Cells before     Cells after
=============  ====================  ===================  ===============  ===============
tk_link_rx     446                   574                  1,630            2,094
tk_coinc       27,264                27,370               79,069           79,330
tk_health_mon  12,082                12,658               54,937           57,150
=============  ====================  ===================  ===============  ===============

The block has 16 link receivers, so the link group gains 2,048 registers.

Unprotected flops
-----------------

.. list-table::
   :header-rows: 1
   :widths: 8 30 42 14 6

   * - Unit
     - Group
     - Worst effect of one upset
     - Bound
     - Bar
   * - COND
     - Readout synchronizers (two flops per readout)
     - One cycle of a false or lost level, which acts as a one-cycle glitch on the readout and can make one false or lost tile hit
     - 2 cycles
     - Yes
   * - COND
     - Glitch filter run, holdoff count and A/B merge state per readout
     - One false or lost tile hit
     - 63 cycles (holdoff), 15 (glitch run and A/B window)
     - Yes
   * - LINK
     - Byte window and frame check registers
     - A frame that fails its CRC reads unknown, flagged as UNKNOWN_TOWER
     - One frame
     - Yes
   * - LINK
     - Hunt history of the eight byte positions
     - A lock taken one frame late, the tower unknown meanwhile
     - One frame
     - Yes
   * - LINK
     - Frame strobe
     - None, because no unit reads the strobe
     - 1 cycle
     - Yes
   * - HEALTH
     - Rate memory read register and the write and bypass data registers of its wrapper
     - A flipped bit of a code word, corrected at the visit or at the HM_STATUS read, and counted in RATE_ECC_COUNT at the write-back of a visit
     - One sweep
     - Yes
   * - COINC
     - Tile and tower delay lines and the tower delays' clear age registers
     - One tile or tower state wrong for one cycle, which acts as one false or lost hit and can open a window
     - 48 cycles (longest delay)
     - Yes
   * - COINC
     - Stretchers
     - One stretched hit lengthened, shortened, added or lost
     - 31 cycles
     - Yes
   * - COINC
     - Condition stage and edge detector history
     - One summary bit or one opener edge wrong, which can change one decision as one noise hit can
     - 1 cycle
     - Yes
   * - SPIKE
     - Edge detector and spike vectors
     - The spikes of one tick change
     - 16 cycles (one tick)
     - Yes
   * - L1, L2
     - Spike latches, gated weights of layer 1, decoded rows and spike outputs
     - The spikes or input sum of one tick change. A neuron that fires falsely then stays silent for its refractory count, as after a noise input that fires it
     - 16 cycles (one tick), 240 after a false fire
     - Yes
   * - L2
     - Threshold copy of each output neuron
     - One spike decision at an update is wrong, which acts as one false or lost spike. A false fire resets the membrane and loads the refractory count, so the neuron stays silent for up to 15 ticks, as after a noise input that fires it
     - 240 cycles (15 ticks)
     - Yes
   * - L1, L2
     - Weight read register, coded copy and write-back word
     - A row written back with one flipped bit, corrected at its next read, or a read-back word corrected by the port decoder
     - One scrub period
     - Yes
   * - CFG
     - Shadow macro output register
     - One bit of one read flipped and corrected, counted in CFG_ECC[15:0] or written back by the scrubber as for a stored upset
     - One read
     - Yes
   * - CFG
     - Uncorrectable flag pair of the shadow read
     - None, because the flag is raised only when both flops agree
     - 1 cycle
     - Yes
   * - CFG
     - Shadow read code and scrub write-back buffer
     - A word written back with one flipped bit, corrected at the next visit
     - One scrub sweep
     - Yes
   * - CFG
     - Running CRC of the sweep
     - One pass spoiled, which the two-pass rule absorbs
     - One pass (448 cycles)
     - Yes
   * - COUNT
     - Step check registers of the time tag
     - One missed COUNT beat
     - 1 cycle
     - Yes
   * - All
     - Heartbeat output registers
     - One extra or missing beat. It can time out only a unit whose WD_TIMEOUT is at most twice its beat interval (HEALTH at the lowest legal value, 64)
     - 1 cycle
     - Yes

Persistent groups in triplets
-----------------------------

The groups below act past their pipeline's depth, so they are held in
triplets although they sit on a memory port or a datapath. Each triplet's
disagreement joins the mismatch flag of its unit and is counted in that unit's
UPSET_COUNT group, one count for each corrected upset. The instance paths are
given from ``tk_top``, and the top-level testbench reaches them by these
names.

======  ===========================================  =====================================================
Unit    Group                                        Triplets
======  ===========================================  =====================================================
HEALTH  Write enable and write address of the rate   ``u_health_mon.u_rate.u_rate_ram.g_macro.u_write``
        memory wrapper                               (bit 8 the enable, bits 7:0 the address)
HEALTH  Bypass flag of the rate memory wrapper       ``u_health_mon.u_rate.u_rate_ram.g_macro.u_bypass``
SPIKE   Pending counts of the 256 inputs             ``u_spike_enc.u_pend`` (bits 2i + 1 and 2i the
                                                     count of input i)
SPIKE   Drop count pipeline that feeds               ``u_spike_enc.u_drop`` (drop flags),
        SPIKE_OVERFLOW                               ``u_spike_enc.u_drop_groups`` (sums of 16 flags),
                                                     ``u_spike_enc.u_drop_count`` (the count of the cycle)
COUNT   Mismatch flag counted in TMR_MISMATCH        ``u_counters.u_mismatch_seen``
======  ===========================================  =====================================================

The rate memory keeps its write data and bypass data in plain registers,
because both hold code words, and a flipped bit is corrected where the word is
read. The macro output still passes only the bypass select before its
register, and the vote of the bypass flag settles well ahead of the macro's
clock-to-output time. A write that is lost or misplaced by upsets in two copies of one triplet
is outside the bar. The record's stored readout index and sweep parity then
still mark the record uncorrectable or stale at its next visit.

A pending count moves by two when its high bit flips, which acts as two false
spikes on an idle input, or as two hits that a saturated input under a storm
takes without dropping them, so SPIKE_OVERFLOW would stay two low. The 512
count bits are therefore a triplet, which adds 1,024 flops to the encoder. The
vote puts one gate ahead of the count adder, and the counts still load in
every cycle. Upsets of one bit in two copies of a count within one cycle move
the count by one or two, as one upset of a plain count would.

The drop count keeps its three stages, so SPIKE_OVERFLOW counts each cycle's
drops three cycles later, as before. Triplets were chosen over a coded word
because every stage is a sum that a code would have to be computed around at
each adder. Upsets of one bit in two copies of one stage in one cycle move
SPIKE_OVERFLOW by the weight of that bit, whatever the drops of the cycle were.
That is up to 256 in the count stage, 16 in a group stage and 1 in the flag
stage.

A counter wider than 16 bits adds its increment into the low 16 bits and, on
their carry, takes its high part plus one from two triplets of its own
(``u_part_up`` and ``u_high_up`` under each counter), which are rebuilt from
the voted count in every cycle. The window timer of the fault manager takes its
high half plus one the same way (``u_fault_mgr.u_timer_high_up``). A flipped
copy is outvoted and replaced at the next clock edge, and its mismatch counts
in UPSET_COUNT of the unit like that of the count itself.

The flag counted in TMR_MISMATCH takes the disagreement of every triplet of
the counters unit, the heartbeat included, and counts its own disagreement as
that of any other counter triplet. An upset of one copy of any of them
therefore adds one to both TMR_MISMATCH and UPSET_COUNT of COUNT, and a real
disagreement in the same or the next cycle is still counted. Upsets in two
copies in one cycle can add or lose one count of TMR_MISMATCH.

Each readout has a single two-flop synchronizer, and its upset acts on the
block exactly as a one-cycle glitch on the readout would. The health monitor
restarts a readout's high time only on a low of at least two cycles, so such a
glitch on a stuck-high readout neither clears its stuck flag nor delays it.
The reset and settle cycles of the conditioner count as high for the same
rule, so a watchdog reset of the conditioner, which clears every synchronizer,
leaves a stuck readout stuck and masked.

The ``busy_i`` and ``pps_i`` synchronizers are three two-flop copies behind a
bitwise vote (``tk_sync_vote``). One upset in any of their six flops is
outvoted, so it gives no false busy level and no false PPS edge. The copies are
not refreshed from the vote, but every flop reloads from the input or the flop
before it, so an upset leaves its copy within two cycles. The latency stays
two cycles. When an input edge meets the clock edge, each copy can resolve it
one cycle early or late on its own, and the vote then takes the edge in one of
those two cycles, as a single synchronizer would. Because such a disagreement
is legal, the copies report no mismatch and add nothing to UPSET_COUNT.

Corrected words of the stores that have no count of their own elsewhere are
counted by store in QUEUE_ECC_COUNT, RATE_ECC_COUNT, FLIGHT_ECC_COUNT,
FAULT_ECC_COUNT and MASKLOG_ECC_COUNT. Their pulse register and counts are
triplets in the fault group of UPSET_COUNT. A coded register that holds a word
on its way out of a store (the rate memory read register at a visit, the
in-flight head register in the cycle its entry leaves, the read register of a
log walk) is corrected like the stored word, so an upset there counts one in
that store's count.

The fault log and the mask log are walked one slot per cycle, and a held entry
with a single-bit error is written back corrected, as the interface
specification gives in Fault log and mask log. While no entry is written,
every held entry is checked once every 32 cycles (0.33 us at 96 MHz). A write
into the log in the read or write-back cycle of a slot postpones that slot by
one walk. Entries can wait hours for the ground, and this walk keeps their
single upsets from adding up.

Upsets in two copies of one triplet, or two bits of one SEC-DED word, are
outside the bar. The specification gives the residual limit of each stored
set: two upsets in one shadow word within one scrub sweep lead to a safe load,
two in one weight row within one scrub period mark the row uncorrectable and
raise WEIGHT_ECC, and two in one copy-pipeline triplet in one cycle can load a
wrong active word that CFG_CRC, taken from the read-back, does not see. Two
upsets in one queued message word send that word undefined, with QUEUE_UNCORR
set in the message. Two upsets in one rate memory word within one sweep make
the word uncorrectable at its next visit, which then restarts that readout's
count in an incomplete window, or takes its last count as 0 or its high time
as the specification gives, with no flag. Two upsets in one in-flight entry
make the event DEAD at the head of the queue, with a FLIGHT_ECC fault. Two upsets in one log entry within one walk (32 cycles
while no entry is written) make the entry uncorrectable, and it reads with bit
30 of its head register set.

Neuron state
------------

The membrane and refractory count of each of the 144 neurons, and the
NN_INVALID flags of both layers, are triplets. They add 5,760 flops to the
neuron state and 64 to the flags. Triplets were chosen over SEC-DED for this
state, although the 128 layer-1 neurons make it the largest group of the
block, because the state is a register that the datapath reads and writes
itself. A code word would put a decoder before the leak shift and an encoder
after the clamp in every neuron, and it would still need a corrected
write-back in every cycle in which the neuron is not updated. The vote adds
one gate to the leak and refractory paths, and the membrane is still written
in the update cycle of its tick (phase 5 in layer 1, phase 9 in layer 2). The
triplets hold their value between updates and refresh from the vote, so an
upset is corrected at the next clock edge and counted once in UPSET_COUNT of
its layer, as every other triplet of the layer is.

The triplets are placed at these instance paths under ``tk_top``, with c the
core (0 to 15), i the neuron of the core (0 to 7) and n the output neuron
(0 to 15):

==================================================================  =========================
Instance                                                            Contents
==================================================================  =========================
``u_neuron_l1.g_core[c].u_core.g_neuron[i].u_update.u_membrane``    Layer-1 membrane, 16 bits
``u_neuron_l1.g_core[c].u_core.g_neuron[i].u_update.u_refractory``  Layer-1 refractory count
``u_neuron_l2.g_out[n].u_out.u_update.u_membrane``                  Layer-2 membrane, 16 bits
``u_neuron_l2.g_out[n].u_out.u_update.u_refractory``                Layer-2 refractory count
``u_neuron_l1.u_invalid``                                           NN_INVALID[15:0]
``u_neuron_l2.u_invalid``                                           NN_INVALID[31:16]
==================================================================  =========================

The registers that compute the next membrane are triplets as well, because an
upset in any of them in the cycles that feed an update would be written into
the voted membrane or count, where the part of the error below 2^k never leaks
away. They are the leak shift copy, the shifted membrane, the leak term and
the sum of each neuron, its tick accumulator, the pair sums of the gated
weights of each output neuron, and the copies of the reset value and
refractory count of each core and output neuron. The threshold copy of each
layer-1 core is a triplet too, because the 8 neurons of the core compare with
it at the same update, and one flipped bit could fire or silence all of them
in one tick. The sum loads at calc and refreshes from its vote otherwise. The
others load in every cycle, so a flipped copy is replaced at the next clock
edge. Each upset is counted once in UPSET_COUNT of its layer. These triplets
add 21,728 flops: 132 for each layer-1 neuron, 72 for each layer-1 core and
230 for each output neuron. Each puts one vote ahead of the logic it feeds
(the shifter select, the subtract, the row adders, the tick adder, the clamp
and threshold compare, and the membrane and count selects), and the
accumulator's vote sits inside its accumulate loop. The threshold copy of an
output neuron stays a plain flop, because only that neuron reads it, so its
upset changes one spike decision.

A layer-2 pair sum adds two gated 6-bit weights into 7 bits, so a flip of its
top bit would move the tick input by 64, twice what one false or lost layer-1
spike can. Layer 1 registers its gated weights one by one, and a flip there
moves the input by at most 32, so those registers stay plain.

================================================================  ==============================================
Instance                                                          Contents
================================================================  ==============================================
``u_neuron_l1.g_core[c].u_core.g_neuron[i].u_update.u_leak``      Leak shift, 4 bits, read two cycles before calc
``u_neuron_l1.g_core[c].u_core.g_neuron[i].u_update.u_shifted``   Shifted membrane, 16 bits, read one cycle
                                                                  before calc
``u_neuron_l1.g_core[c].u_core.g_neuron[i].u_update.u_leaked``    Leak term, 16 bits, read at calc
``u_neuron_l1.g_core[c].u_core.g_neuron[i].u_update.u_sum``       Sum, 18 bits, clamped at the update
``u_neuron_l1.g_core[c].u_core.g_neuron[i].u_acc``                Tick input sum, 12 bits, read at calc
``u_neuron_l1.g_core[c].u_core.u_reset_value``                    Membrane reset value, 16 bits
``u_neuron_l1.g_core[c].u_core.u_refractory_value``               Refractory count loaded at a spike, 4 bits
``u_neuron_l1.g_core[c].u_core.u_threshold``                      Spike threshold, 16 bits, read at the update
``u_neuron_l2.g_out[n].u_out.u_update.u_leak``                    As in layer 1
``u_neuron_l2.g_out[n].u_out.u_update.u_shifted``                 As in layer 1
``u_neuron_l2.g_out[n].u_out.u_update.u_leaked``                  As in layer 1
``u_neuron_l2.g_out[n].u_out.u_update.u_sum``                     As in layer 1
``u_neuron_l2.g_out[n].u_out.u_pair``                             Gated weights added in pairs, four sums of
                                                                  7 bits, read by the row adders
``u_neuron_l2.g_out[n].u_out.u_acc``                              Tick input sum, 13 bits, read at calc
``u_neuron_l2.g_out[n].u_out.u_reset_value``                      As in layer 1
``u_neuron_l2.g_out[n].u_out.u_refractory_value``                 As in layer 1
================================================================  ==============================================

Calc falls one cycle before the update, in phase 4 of layer 1 and phase 8 of
layer 2. Upsets of the same bit in two copies of one triplet within one cycle
leave the membrane or count wrong, or, in a cycle that feeds an update, write
a wrong value into it. This is the residual limit of the neuron state.

Weight write-back and read-back
-------------------------------

Each weight bank registers the macro output (``read_reg``) and decodes it into
two registers. The decoded row (``data_reg``) feeds only the weight gates of
the datapath. The coded copy (``code_reg``) holds the encode of the decoded
row, or the word as read when it is uncorrectable. The scrub write-back and
the host read-back are both taken from the coded copy, and the weight port
decodes the read-back after its own triplet (``u_port.u_rdata``, which holds
the 63-bit code word). NN_WSTATUS is still taken from the triplicated
flags of the bank, because the copy of a corrected row is clean. An
uncorrectable word is never written back, and its read-back returns the
decoded bits of the word as read, with NN_WSTATUS[1] set.

An upset of the decoded row therefore changes the sums of one tick, as a
noise spike would, and never reaches the memory or NN_RDATA. An upset of the
coded copy in the cycle it is taken gives a write-back word with one wrong
bit, which is corrected and counted at the next read of the row one tick
later, or a read-back word that the port decoder corrects. A second upset in
that stored row before its next read makes it uncorrectable, which is the
residual limit of the weight rows. The coded copy is loaded in the same cycle
as the decoded row, from the registered macro output, so the encoder follows
the decoder on the path from ``read_reg`` and the macro output still meets
a register before any logic.

How it is tested
----------------

Each unit test flips single copies of its triplets and single bits of its
SEC-DED words during traffic and checks its outputs against the testbench's
own model, and that the unit's mismatch output is high in exactly the cycles
of the flips. At the top level, the ``tb_upset_*`` cases flip copies and
memory bits by hierarchical name pattern during events, commits, scrubbing and
host accesses, and check decisions, messages, counts, read-backs, PREADY and
UPSET_COUNT against the model. The testbench reaches only triplet copies and
memory arrays, so the unprotected flops above are not upset at the top level.
The voted synchronizer has a leaf test of its own (``leaf_sync_vote`` and
``leaf_sync_vote_iv``) that flips each of its flops in turn and checks the
voted output every cycle.

The ``neuron_core`` unit test flips single copies of the datapath,
accumulator and parameter copy triplets of a layer-1 core, over half of them
in the cycle in which the register feeds calc or the update. It checks spikes,
membranes and refractory counts at every tick against its own model, and the
mismatch output in the cycle of each flip. At the top level,
``tb_upset_neuron_datapath`` flips copies of the same triplets in both layers
every 2 to 5 cycles, so that every tick phase is hit, and checks decisions,
messages and UPSET_COUNT of both layers against the model.

``spike_pend_upset`` flips one copy of the pending count of an idle input and
of an input saturated by a storm, in both bits, and compares the spikes, the
drop count and the mismatch flag with an upset-free reference of the encoder.
``neuron_out_pair_upset`` flips one copy of a layer-2 pair sum, the top bit
included, and checks that the membrane after the update is unchanged and that
the mismatch flag rises in one cycle. ``neuron_out_scrub_count`` checks that a
correction is counted only when its write-back is done, also when a host write
of the row takes the write-back's slot or a local reset comes between.

The log walk has a leaf test (``leaf_log_fifo``) that runs the log FIFO at the
sizes of both logs and at four entries against a model of its slots, with
random pushes, pops and bit flips. It checks every write-back cycle, and two
upsets in one entry more than one walk apart, which leave the entry reading
as written. ``fault_mgr`` and ``health_mon`` repeat that case on their own
logs. The corrected-word pulses of the message queue, the in-flight queue and
the rate memory are checked against the models of ``evt_out_upset``,
``trigger_upset`` and ``health_mon``, and the register reads in ``cfg_regs``.

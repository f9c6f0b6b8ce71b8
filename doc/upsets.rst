Upset protection
================

Every flip-flop and memory word of the block falls in one of three groups.
Control state, counters, the active configuration and the decision path are
held in triplicated registers (``tk_tmr_reg``), whose copies are voted and
refreshed every cycle, so a single upset is corrected at the next clock edge
and counted in UPSET_COUNT of its unit group. Stored data (weights, the shadow
set, the rate memory, the in-flight queue, the fault log, the mask log and the
message queue) is held in SEC-DED words, so a single upset is corrected when
the word is read and counted where the specification says. The remaining flops
are unprotected, and the table below lists them by group with the worst effect
of one upset, found by reading the RTL.

The release bar is that a single upset never hangs a port or the decision
path, never leaves a wrong weight, configuration word, mask or log entry in
place without a fault, never raises a false fault, and never changes a
decision or count without a flag in that event's message. The last column
says whether a group meets it. Every group that does not is listed in the
known issues as blocking the release.

Unprotected flops
-----------------

=============  ==========================================================  ==============================================================================  ====
Unit           Group                                                       Worst effect of one upset                                                       Bar
=============  ==========================================================  ==============================================================================  ====
COND           Readout synchronizers (two flops per readout)               One cycle of a false or lost level, which the glitch filter passes at width 1   No
COND           Glitch filter, holdoff and A/B merge state per readout      One false or lost tile hit, which can change one decision without a flag        No
LINK           Byte window and frame check registers                       A frame that fails its CRC reads unknown, flagged as UNKNOWN_TOWER              Yes
LINK           Hunt history of the eight byte positions                    A lock taken one frame late, the tower unknown meanwhile                        Yes
LINK           CRC, sync, sequence and lock-loss counters                  One link error count wrong until the link group is reset                        No
LINK           Frame strobe                                                None, because no unit reads the strobe                                          Yes
HEALTH         Rate memory read register and the write and bypass data     A flipped bit of a code word, corrected at the visit or at the HM_STATUS read   Yes
               registers of its wrapper
COINC          Tile and tower delay lines, taps and output registers       One tile or tower state wrong for one cycle, which can open a window            No
COINC          Stretchers, condition stage and edge detector history       One summary bit or one opener edge wrong, changing one decision                 No
COINC          Periodic pulse counter and its decoded period               Every later periodic pulse shifted until the next host commit or safe load      No
SPIKE          Edge detector, pending counts and spike vectors             The spikes of one or more ticks change without a flag                           No
L1, L2         Spike latches, gated weights, accumulators, membranes,      The spikes of the following ticks change without a flag                         No
               refractory counts, decoded rows, parameter copies
CFG            Shadow macro output register                                One bit of one read flipped and corrected, counted in CFG_ECC[15:0] or          Yes
                                                                           written back by the scrubber as for a stored upset
CFG            Uncorrectable flag pair of the shadow read                  None, because the flag is raised only when both flops agree                     Yes
CFG            Shadow read code and scrub write-back buffer                A word written back with one flipped bit, corrected at the next visit           Yes
CFG            Running CRC of the sweep                                    One pass spoiled, which the two-pass rule absorbs                               Yes
COUNT          Step check registers of the time tag                        One missed COUNT beat                                                           Yes
All            Heartbeat output registers                                  One extra or missing beat. It can time out only a unit whose WD_TIMEOUT is      Yes
                                                                           at most twice its beat interval (HEALTH at the lowest legal value, 64)
=============  ==========================================================  ==============================================================================  ====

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

The drop count keeps its three stages, so SPIKE_OVERFLOW counts each cycle's
drops three cycles later, as before. Triplets were chosen over a coded word
because every stage is a sum that a code would have to be computed around at
each adder. Upsets in two copies of one stage in one cycle leave SPIKE_OVERFLOW
wrong by at most the drops of that cycle.

The flag counted in TMR_MISMATCH counts its own disagreement as that of any
other counter triplet, so an upset of one copy adds one to both TMR_MISMATCH
and UPSET_COUNT of COUNT, and a real disagreement in the same or the next
cycle is still counted. Upsets in two copies in one cycle can add or lose one
count of TMR_MISMATCH.

Each readout has a single two-flop synchronizer, and its upset acts on the
block exactly as a one-cycle glitch on the readout would.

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
set in the message. Two upsets in one log entry within one walk (32 cycles
while no entry is written) make the entry uncorrectable, and it reads with bit
30 of its head register set.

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

The log walk has a leaf test (``leaf_log_fifo``) that runs the log FIFO at the
sizes of both logs and at four entries against a model of its slots, with
random pushes, pops and bit flips. It checks every write-back cycle, and two
upsets in one entry more than one walk apart, which leave the entry reading
as written. ``fault_mgr`` and ``health_mon`` repeat that case on their own
logs. The corrected-word pulses of the message queue, the in-flight queue and
the rate memory are checked against the models of ``evt_out_upset``,
``trigger_upset`` and ``health_mon``, and the register reads in ``cfg_regs``.

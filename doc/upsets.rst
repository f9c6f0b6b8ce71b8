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

=============  ==========================================================  ==============================================================================  ====
Unit           Group                                                       Worst effect of one upset                                                       Bar
=============  ==========================================================  ==============================================================================  ====
COND           Readout synchronizers (two flops per readout)               One cycle of a false or lost level, which the glitch filter passes at width 1   No
COND           Glitch filter, holdoff and A/B merge state per readout      One false or lost tile hit, which can change one decision without a flag        No
LINK           Byte window and frame check registers                       A frame that fails its CRC reads unknown, flagged as UNKNOWN_TOWER              Yes
LINK           Hunt history of the eight byte positions                    A lock taken one frame late, the tower unknown meanwhile                        Yes
LINK           Frame strobe                                                None, because no unit reads the strobe                                          Yes
HEALTH         Rate memory wrapper ``bypass_reg``                          At a visit, another readout's record, which its stored index marks              No
                                                                           uncorrectable. One HM_STATUS read can return another readout's count
                                                                           or the count from before the last visit
HEALTH         Rate memory read register and write-back registers          A flipped bit is corrected at the visit, a misplaced write-back makes two       Yes
                                                                           records uncorrectable, and a lost one leaves a stale record, taken as at
                                                                           a visit lost in a local reset
COINC          Tile and tower delay lines, taps and output registers       One tile or tower state wrong for one cycle, which can open a window            No
COINC          Stretchers, condition stage and edge detector history       One summary bit or one opener edge wrong, changing one decision                 No
SPIKE          Edge detector, pending counts and spike vectors             The spikes of one or more ticks change without a flag                           No
SPIKE          Drop count adder pipeline                                   SPIKE_OVERFLOW off by the dropped hits of one cycle                             No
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

Each readout has a single two-flop synchronizer, and its upset acts on the
block exactly as a one-cycle glitch on the readout would. The health monitor
restarts a readout's high time only on a low of at least two cycles, so such a
glitch on a stuck-high readout neither clears its stuck flag nor delays it.

The ``busy_i`` and ``pps_i`` synchronizers are three two-flop copies behind a
bitwise vote (``tk_sync_vote``). One upset in any of their six flops is
outvoted, so it gives no false busy level and no false PPS edge. The copies are
not refreshed from the vote, but every flop reloads from the input or the flop
before it, so an upset leaves its copy within two cycles. The latency stays
two cycles. When an input edge meets the clock edge, each copy can resolve it
one cycle early or late on its own, and the vote then takes the edge in one of
those two cycles, as a single synchronizer would. Because such a disagreement
is legal, the copies report no mismatch and add nothing to UPSET_COUNT.

Upsets in two copies of one triplet, or two bits of one SEC-DED word, are
outside the bar. The specification gives the residual limit of each stored
set: two upsets in one shadow word within one scrub sweep lead to a safe load,
two in one weight row within one scrub period mark the row uncorrectable and
raise WEIGHT_ECC, and two in one copy-pipeline triplet in one cycle can load a
wrong active word that CFG_CRC, taken from the read-back, does not see. Two
upsets in one queued message word send that word undefined, with QUEUE_UNCORR
set in the message.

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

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
LINK           Evaluated fields after the CRC check                        One frame's tower state wrong, which can change one decision without a flag     No
LINK           Lock flag, lock slot, expected sequence, discard count      Lock drops, and the tower reads unknown for a few frames with no fault logged   Yes
HEALTH         Rate memory wrapper ``bypass_reg``                          Caught by the sweep parity, except at the first visit after a local reset       No
COINC          Tile and tower delay lines, taps and output registers       One tile or tower state wrong for one cycle, which can open a window            No
COINC          Stretchers, condition stage and edge detector history       One summary bit or one opener edge wrong, changing one decision                 No
COINC          Window t0 and summary registers of ``tk_trig_window``       The open event's t0 or summary wrong, so its decision cycle or class changes    No
SPIKE          Edge detector, pending counts and spike vectors             The spikes of one or more ticks change without a flag                           No
SPIKE          Drop count adder pipeline                                   SPIKE_OVERFLOW off by the dropped hits of one cycle                             No
L1, L2         Spike latches, gated weights, accumulators, membranes,      The spikes of the following ticks change without a flag                         No
               refractory counts, decoded rows, parameter copies
TRIGGER        ``busy_i`` synchronizer (two flops)                         One cycle of busy flipped, so one cycle is counted dead or live wrongly         No
                                                                           and the event due then can change to or from DEAD
CFG            ``s_apb_prdata``                                            One APB read returns a wrong value                                              No
CFG            Check pipeline of ``tk_cfg_check``                          A good commit is refused, or a host's out-of-range word passes the check        No
CFG            Shadow read code and scrub write-back buffer                A word written back with one flipped bit, corrected at the next visit           Yes
CFG            ``rd_single_o`` of the shadow                               CFG_ECC[15:0] off by one, or a write-back deferred to the next visit            No
CFG            Running CRC of the sweep                                    One pass spoiled, which the two-pass rule absorbs                               Yes
COUNT          ``pps_i`` synchronizer (two flops)                          One false PPS edge, taken as an early pulse or a phase step                     No
COUNT          Step check registers of the time tag                        One missed COUNT beat                                                           Yes
All            Heartbeat output registers                                  One extra or missing beat. It can time out only a unit whose WD_TIMEOUT is      Yes
                                                                           at most twice its beat interval (HEALTH at the lowest legal value, 64)
CFG, HEALTH    Mismatch output registers, and that of the fault manager    One UPSET_COUNT step too many or too few                                        No
=============  ==========================================================  ==============================================================================  ====

The two-flop synchronizers of asynchronous inputs cannot be voted before the
edge is known. Their upset acts on the block exactly as a one-cycle glitch on
the input would.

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

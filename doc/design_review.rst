Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was found later by
reading the plan. Each finding below was worked through as a concrete case,
the plan was changed, and the last column names the test, assertion or run
that covers it. Test names are the names that ``make test`` prints.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Openers were levels. A calorimeter flag held for a whole frame with W = 4 opened three windows, so one photon got three decisions.
     - High
     - Every opener source is edge-detected on its own after stretching.
     - coinc_directed (one window per particle for all 32 x 32 window and stretch settings), tb_one_particle_* cases, formal decision_latency (unbounded at the proof size) and decision_latency_bmc (32 cycles), see known issues
   * - 2
     - W = 1 and L = 255 with a window every cycle put about 250 events into a 128-entry in-flight queue.
     - High
     - One re-arm cycle follows each window, so events are at least W + 1 apart and 128 entries suffice.
     - coinc_directed (openers every cycle, events W + 1 apart), trigger_latency (127 events in flight), the never-full assertion in tk_trigger_chk, tb_min_spacing, formal flight_fifo (unbounded at the proof size) and flight_fifo_bmc (32 cycles), see known issues
   * - 3
     - A commit made every cycle from its start dead, so events already in flight were decided dead and the loss was counted twice.
     - High
     - Window inhibition does not make an event in flight dead. Those events are decided on the old configuration.
     - tb_commit_in_flight, tb_commit_drain (an event opening in the cycle before the inhibit, decisions and dead cycles exact), cfg_commit
   * - 4
     - Auto-mask and host configuration shared one commit of the whole shadow set, so a half-written host shadow went live with a mask change, or a host commit undid the auto-mask.
     - High
     - The monitor keeps its own triplicated auto-mask. A host commit copies the shadow set only, a mask update applies only the staged mask, and requests on one cycle share one sequence.
     - health_mon, cfg_commit (host commit and mask request on one cycle), cfg_random (mask updates between random shadow writes, CFG_CRC of the active set against the model), tb_commit_with_mask, tb_commit_before_mask, tb_mask_mid_physics, tb_hot_readout
   * - 5
     - The output unit waiting on TREADY, or a silent link, stopped its heartbeat, and the watchdog reset it in mid-message.
     - High
     - Heartbeats come from internal progress that does not depend on inputs. TVALID never falls before a handshake.
     - evt_out (TREADY held low, heartbeat gap measured), link_rx (silent link), fault_mgr, tb_backpressure, tb_long_waits (TREADY low, busy held and a silent link, each for ten timeouts, no reset and no lost message), tb_stuck_* (a stuck unit stops beating and is reset)
   * - 6
     - A local reset of the trigger unit lost the in-flight events, and a reset of the coincidence unit let a cleared delay line read as no hit.
     - High
     - The in-flight queue and its timer survive a trigger reset. Windows are inhibited during and after front-end and trigger resets, and tiles and towers read unknown until the unit settles.
     - trigger_latency (local resets with events in flight), coinc_directed (local reset inside an open window), tb_local_reset_* (every unit, decisions and counters checked against the model, an access in the first cycle after each reset)
   * - 7
     - Spike overflow and weight errors arose after the event's flags had entered the in-flight queue, so a corrupt neural vector was accepted unflagged.
     - Medium
     - Neural flags travel per tick with the layer-2 output and join the event with its neural vector.
     - neural (overflow flag per tick, and a double-bit layer-2 row that marks its output neuron invalid with one fault), trigger_latency (random per-tick flags joined over each event's neural window), tb_storm and tb_storm_high (flags of every message against the model), tb_upset (single weight upsets, no flag), tb_weights_uncorr_veto and tb_weights_uncorr_accept (a layer-1 and a layer-2 row made uncorrectable, WEIGHT_UNCORR and CORE_INVALID in every message, the WEIGHT_ECC entries and the interrupt, and the row rewritten, against the model under both settings of POLICY)
   * - 8
     - The neural window was taken from t0, but the encoder bins earlier, so about one event in eight lost its own tick.
     - Medium
     - The neural window is the ticks that overlap t0 - p to t0 + W - 1, with p = 2.
     - tb_neural (t0 on every tick phase), trigger_latency
   * - 9
     - After a PPS outage a clock 20 ppm fast drifted out of tolerance and every returning pulse was ignored as early, forever.
     - Medium
     - While flywheeling, two pulses at the nominal spacing re-acquire whatever the phase.
     - counters (PPS outages, then pulses on a drifting clock at a new phase, 19 re-acquisitions in the run), tb_pps
   * - 10
     - OR merge with the veto ORed over the whole window gave 5 to 11 percent accidental vetoes at a 10 kHz dark rate.
     - Medium
     - AND merge is the science default, and the veto is sampled on the track's rising cycle.
     - input_cond (AND and OR merge), coinc_directed (veto sampled on the track's rising cycle), tb_acceptance_97
   * - 11
     - A stuck readout classified only at window ends, plus the sweep and a commit, was masked about 480 cycles after the second window.
     - Medium
     - Stuck is found at every sweep visit and hot as soon as the count reaches hot-on. The rate window must exceed the sweep plus the longest commit.
     - health_mon (hot at exactly HOT_ON, stuck at every visit), tb_hot_readout, tb_stuck_readout
   * - 12
     - The weight memories are exactly 4,096 bits, so the rule "macros above 4,096 bits" made all 80 of them flops.
     - Medium
     - A per-instance parameter selects the macro, and every weight memory sets it.
     - make synth (the summary counts 80 weight macros and fails otherwise)
   * - 13
     - Synthesis can merge the three copies of a triplicated register, which share clock, reset and next value, and reduce the voter to a wire. Every RTL test still passes.
     - High
     - The copies carry keep attributes, synthesis is told to keep them, and a test synthesizes the register and counts three flops per bit.
     - leaf_tmr_keep (three flops per bit after synthesis), make synth (every triplicated bit checked), make gates-upset (single-copy upsets in the routed unit netlists, see known issues)
   * - 14
     - An upset in a stored t0 of the in-flight queue moved its due time into the past, so the head never left and every later decision was missed.
     - High
     - In-flight entries are stored with SEC-DED, the pointers are triplicated, and the head leaves when due or overdue.
     - trigger_upset (upsets in stored entries, the head and pointer copies, every decision on time), tb_upset_flight_ecc (every slot flipped once while three events wait at L = 255, each decided on time)
   * - 15
     - APB writes during a commit let words of the next configuration into the active set, past the range check.
     - High
     - Shadow accesses wait with PREADY low from the commit request until the copy ends.
     - cfg_commit (shadow writes queued behind the commit request and during its drain complete after the copy, and the older value is applied)
   * - 16
     - A local reset of the coincidence unit cleared an open window, so its event was never decided.
     - High
     - The window timer, t0 and summary are cleared only by the global reset. The window closes on time with the unknown flags set.
     - coinc_directed (local reset at +1, +5, +31 and +32 into a 32-cycle window), tb_local_reset_coinc
   * - 17
     - A local reset of the event output lost the cut message and the messages of events accepted during the reset.
     - High
     - Output reset and settle count as dead, the message queue survives the reset, a cut message is closed with an abort word and sent again, and its slot is freed only after the complete message.
     - evt_out_reset (150 abort words and resends, no message lost), tb_local_reset_evt_out, tb_evt_out_cut (closing word and resend at the ports)

Closure changes
---------------

The changes made for closure (heartbeats from each unit's own control, the
counters unit as a watched unit, the shadow scrubber, the commit and
mask-update timing and the added triplication) were reviewed by a reviewer who
had only the requirements and the specification. The specification, the
reference model and the RTL were fixed together for each finding.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - A host commit refused by its check, with no mask request joined, has no copy, yet shadow accesses were held until the copy ends. The host's corrected write could stall with PREADY low while CFG kept beating, and COMMIT_BUSY and the start of a waiting request were undefined.
     - High
     - A refused sequence ends at s + 454. The shadow hold and COMMIT_BUSY end there, a held write completes at s + 456 and a held read at s + 459, and a waiting request is taken at s + 455. With a mask request joined, the hold also ends at s + 454 and the sequence goes on as a mask-only sequence.
     - cfg_refuse_timing (exact PREADY, COMMIT_BUSY, inhibit and flush cycles, alone and with a mask joined), tb_refused_commit (a refused commit followed at once by a shadow write, a shadow read and a second commit, and one that a mask request joined)
   * - 19
     - A flush in mid-tick let layer 1 and layer 2 add input from hits made under the old set into the cleared membranes, so events after the settle time saw neural state built from the old configuration.
     - High
     - The ticks being computed at the flush are held in both layers: zero input, membranes cleared at their update and NEURAL_HELD. The held ticks are given for every phase of the flush, and none lies in the window of an event that opens after the settle time.
     - neural (a flush at each of the 16 tick phases, outputs, flags and membranes against the reference), tb_flush_phases (16 host commits, one flush on each phase, decisions and neural vectors against the model)
   * - 20
     - A mask-only sequence restarted the periodic pulse, so a chattering readout whose mask changes came more often than CAL_PERIOD stopped every periodic trigger.
     - High
     - Only host commits and safe loads restart the periodic phase.
     - tb_periodic_chatter (CAL_PERIOD 6000, 28 mask updates at most 2,304 cycles apart, each of the 5 periodic triggers at its predicted cycle)
   * - 21
     - The Deadtime section and the local-reset table gave two rules for events in flight during a TRIGGER local reset, and tick outputs that arrived during the reset could be lost without NEURAL_HELD.
     - Medium
     - One rule, in the DEAD definition. The in-flight queue, its decision timer and the record of tick outputs are kept through the reset, tick outputs are recorded during it, and an event is DEAD only when cycle t0 + L - 1 falls in the reset or settle time.
     - trigger_local_reset (25 resets, events in flight at every age), tb_local_reset_trigger (events decided in and after the settle time, the last with neural input that arrived during the reset)
   * - 22
     - A HEALTH local reset cleared classification and the mask log but kept the staged mask, so a stuck-high auto-masked readout was unmasked at the first visit, and unread mask-log entries vanished without a dropped count.
     - High
     - The reset keeps the flags, the staged and active masks, the last counts, the high times and the mask log with its dropped count. The first visit of each readout restarts its count in an incomplete window, which decides neither hot-off nor dead, and keeps the high time while the level stayed high.
     - health_mon (a reset with a stuck-high masked readout and a full log with drops), tb_local_reset_health (no unmask, mask-log entries and dropped count exact)

Upset hardening
---------------

The single-upset protection after hardening (triplets, SEC-DED stores, voted
synchronizers, UPSET_COUNT and local resets) was reviewed by a reviewer who
had only the requirements and the block's documents, with the RTL open only to
confirm a case. Each finding was confirmed in the RTL, and the specification,
the reference model and the RTL were fixed together.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - A weight row read with one corrected bit was re-encoded for its scrub write-back from the plain decoded row register. An upset of that register in its encode cycle wrote a wrong row back under a valid code, so every later read decoded clean and the wrong weight stayed without WEIGHT_ECC until the host rewrote the row.
     - High
     - Each bank keeps a coded copy of the read word, the encode of its decode or the word as read when it is uncorrectable, and writes back only from that copy and never an uncorrectable word. The decoded register feeds the datapath alone.
     - neural (a single-bit weight error, then the decoded row register flipped in its encode cycle, 12 times: rows in memory, corrections counted, outputs against the reference), tb_upset_weight_writeback (a single-bit error in 12 rows of both layers, then the decoded row register or, in a second pass, the coded copy flipped in the write-back load cycle: every row read back exact, NN_ECC_COUNT one correction a row for the decoded row and two for the coded copy, decisions and messages against the model)
   * - 24
     - The host's weight read-back was captured into its triplet from the same plain decoded register, so one upset there was taken by all three copies and NN_RDATA read wrong with NN_WSTATUS clean. NN_INVALID was read from a plain register in both layers.
     - Medium
     - The read-back triplet holds the coded copy of row 23 and is decoded at the port. The invalid flags of both layers are triplets.
     - neural (the decoded row register flipped during 12 host reads, NN_RDATA exact and NN_WSTATUS as stored, and upsets of the invalid flag triplets), tb_upset_weight_writeback (the decoded row register and then the coded copy flipped in the capture cycle of host reads of 12 rows of both layers: NN_RDATA exact, NN_WSTATUS clean, nothing counted), tb_upset_membranes (invalid flag copies of both layers, UPSET_COUNT against the model)
   * - 25
     - TMR_MISMATCH counted through one plain flop. An upset set it with no disagreement, so the count was one high, or cleared it in the cycle after a real disagreement, which was then never counted, and TMR_MISMATCH and UPSET_COUNT disagreed.
     - Medium
     - The flop is a triplet whose own disagreement joins the counted group, so an upset of one copy counts once in both registers.
     - counters_upset (copy upsets of the flag alone, in the cycle of a real disagreement and in the cycle after one), the a_mismatch_count assertion in tk_counters_chk, tb_upset_tmr_mismatch (both registers against the model)
   * - 26
     - The rate memory's write enable and write address were plain flops. A write lost at a visit left an old sweep parity, the next visit found every word uncorrectable and restarted the window, and a stuck readout was masked about 4,000 sweeps late with HM_STATUS reading 0 and no fault, log entry or count. A wrong address spoiled two readouts.
     - High
     - The write enable, the write address and the bypass flag of the wrapper are triplets, as the weight bank's port registers are, and their disagreement counts in UPSET_COUNT of HEALTH.
     - health_mon (a copy of the enable, an address bit or the bypass flag upset at each visit of a readout from its stuck-high onset to its mask, and a bypass copy upset after the memory read of 24 HM_STATUS accesses), leaf_ram_1r1w (copy upsets in random traffic), tb_upset_rate_write (mask time and HM_STATUS against the model)
   * - 27
     - The fault and mask logs were SEC-DED but never scrubbed. A corrected entry was not written back, so a second upset while the entry waited for the ground made it uncorrectable and its unit, cause and time were lost.
     - Medium
     - A walk reads one slot of each log every cycle and writes a corrected entry back in the cycle after, unless an entry is written into that log in either cycle. The residual limit is two upsets in one entry within one walk of 32 cycles.
     - leaf_log_fifo (two upsets in one entry a walk apart, against a model of the slots), fault_mgr and health_mon (the same on their own logs), tb_upset_log_walk (FAULT_ECC_COUNT, MASKLOG_ECC_COUNT and the entries read back against the model)

Hardening changes, neural and decision path
-------------------------------------------

The changes made after the review of the upset protection were reviewed with
the RTL open, by working single upsets through every flop of the changed logic
at each phase of its pipeline, at reset, during a host access and during a
scrub. This part covers the coded weight copy and the weight scrub, the neuron
state, update datapath, accumulator and parameter copy triplets of both layers,
the spike drop count and the encoder's settle time, the TMR_MISMATCH flag with
the counters' upset groups, and the trigger's registered dead state and
look-ahead dead test. No triplet was found that loses a write to its refresh or
counts one upset twice or in another UPSET_COUNT group, and the write-back and
read-back of the weights stay correct for one upset in any register of the
bank. Timing was not measured again. Rows 28 to 30, 32 and 34 are shown by
tests that failed on the reviewed RTL, and rows 31 and 33 were found by
reading.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 28
     - A pending count of the spike encoder is a plain two-bit flop, bounded by the upset table at one false or lost spike. A flip of its high bit on an idle input gives two false spikes in the next two ticks, and on an input saturated by a storm it takes two drops off SPIKE_OVERFLOW for good.
     - Low
     - The pending counts are a triplet in the encoder's UPSET_COUNT group, so one upset changes no spike and no drop.
     - spike_pend_upset (one copy flipped, spikes, drops and the mismatch flag against its own reference)
   * - 29
     - The layer-2 pair register, which holds the sum of two gated weights since the pairs were moved ahead of it for timing, is plain. A flip of its top bit moves an output neuron's tick input by 64, while one false or lost layer-1 spike moves it by at most 32, and the error stays in the voted membrane.
     - Low
     - The pair sums are a triplet in the UPSET_COUNT group of layer 2, so one upset leaves the tick input unchanged.
     - neuron_out_pair_upset (one copy flipped, membrane and mismatch flag)
   * - 30
     - An upset of one copy of the counters unit's heartbeat triplet counts in UPSET_COUNT of COUNT but not in TMR_MISMATCH, because the flag that TMR_MISMATCH counts leaves out the heartbeat's disagreement. The reference model counts every triplet of the unit, so the two registers disagree with it and with each other.
     - Low
     - The flag takes the heartbeat's disagreement, so TMR_MISMATCH counts every triplet of COUNT as UPSET_COUNT does.
     - counters_beat_upset, tb_upset_count_beat (TMR_MISMATCH and UPSET_COUNT of COUNT against the model)
   * - 31
     - An upset of the plain threshold copy in an update cycle can fire a neuron that would not fire. The fire resets the membrane and loads the refractory count, so the neuron is silent for up to 15 ticks, while the upset table gives the group a bound of one tick. A noise input that fires the neuron acts the same way, so the bar is met, but the bound is short.
     - Low
     - The upset table gives this group, and the false fires of the spike latches and gated weights, a bound of 240 cycles. The layer-1 copy, which eight neurons share, is a triplet since row 40.
     - None for layer 2. Found by reading. Layer 1 see row 40.
   * - 32
     - A weight memory counts a correction when it takes the corrected row for write-back, while the specification counts it when the write-back is done. A host write of the row in the write-back's slot drops the write-back, as specified, but the correction stays counted, and a local reset of the layer in the tick between them drops the write-back, so the row is corrected and counted a second time.
     - Low
     - The correction is counted in the cycle after the write-back itself, a hit of the held row that neither the zero sweep nor a host write takes over.
     - neuron_out_scrub_count
   * - 33
     - Beyond the single-upset bar, the upset protection document gives upsets of one bit in two copies of one drop-count stage in one cycle as leaving SPIKE_OVERFLOW wrong by at most the drops of that cycle. The same bit in two copies of the count stage moves the count by up to 256, and of a group stage by up to 16, whatever the drops were.
     - Low
     - The residual limit is given as the weight of the flipped bit, up to 256 in the count stage.
     - None. Found by reading.
   * - 34
     - The mismatch of a triplet in a weight memory or a weight port passes one register more than the membranes and the other triplets of its layer before the layer counts it. An upset of a weight memory flag in cycle n and of a membrane in cycle n + 1 count once in UPSET_COUNT, and upsets of both in one cycle count twice, while the register map counts the cycles with a disagreement.
     - Low
     - The memories and ports pass their disagreement on without a register of their own, so every triplet of a layer reaches its count through the layer's mismatch triplet alone.
     - neuron_out_mismatch (upsets in one cycle and in adjacent cycles), tb_upset_count_adjacent (UPSET_COUNT of L2 against the model)

Hardening of the monitoring, logging and link path
--------------------------------------------------

The changes made after the upset hardening review to the log walks, the
corrected-error counts, the rate memory write and bypass triplets, the link
error counter triplets, the periodic pulse triplets and the stuck rule were
reviewed against the single-upset bar, the Upset protection document and the
interface specification. Their changes were read in full, and so was the final
RTL of tk_link_rx, tk_coinc_cond, tk_coinc, tk_health_ro, tk_health_rate,
tk_health_mon, tk_ram_1r1w, tk_log_fifo, tk_health_log, tk_ecc_count,
tk_fault_mgr and tk_evt_out. In tk_trigger, tk_cfg, tk_cfg_regs, tk_top and
tk_defs.vh only the changed lines and the logic around them were read. Each
case was worked through the RTL cycle by cycle. Where no fix is listed, the
finding is open and stands in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 35
     - A HEALTH local reset that starts in the cycle of a visit, or one or two cycles after it, leaves that visit without effect, so the rate word it read is not written back. The visit still counts a corrected word in RATE_ECC_COUNT, and the first visit after the reset counts the same word again, so one upset counts two.
     - Low
     - The corrections of a visit travel with it and are counted with its write-back (cycle v + 2), which the reset already drops. Corrected memory errors gives v + 2 as the count cycle.
     - health_rate_reset_ecc (one flip of a last count, resets at v, v + 1 and v + 2, one correction for each flip)
   * - 36
     - The first visit after a HEALTH local reset restarts the window count and does not use the stored count word, yet a corrected count word is counted in RATE_ECC_COUNT. The specification exempts only the words of the first visits after the global reset, so it does not say whether this correction counts.
     - Low
     - Replaced by row 39. The count word at the first visit after a local reset counts once, at the write-back of that visit.
     - health_rate_reset_ecc (count words flipped before the first visit after a local reset and before visits that a reset leaves without effect, one correction each at v + 2), tb_upset_rate_ecc_reset
   * - 37
     - A COND local reset clears the synchronizers, so every readout reads low for the reset and two more cycles. That low restarts the high time of every stuck-high readout, its stuck flag clears at the next visit, and the next mask update removes its auto-mask until the high time reaches HM_STUCK again (9,600 cycles at the reset value). With HM_DEAD_ON at its reset value of 0 nothing else keeps the readout masked, and in AND mode its tile then has no veto. Row 22 removed the same effect for a HEALTH local reset.
     - Medium
     - Every cycle in which COND is in local reset or settling counts as high for the stuck rule, as the monitor's own reset cycles do. The conditioner's settle flag reaches every level tracker of the monitor.
     - health_cond_reset (conditioner resets at six phases around the visit of a stuck-high masked readout, which stays stuck and masked). No top-level case, because the reference model refuses a readout that is high within 24 cycles of a conditioner reset
   * - 38
     - The pulse and count triplets of the corrected-error counts (UPSET_COUNT group 11) were flipped by no test, and the model's upset scopes had no entry that names them, so a top-level case could not place such an upset.
     - Low
     - A unit test flips single copies of every triplet of the counts while all five stores pulse, the model's upset scopes name the counts in group 11, and a top-level case flips them around the visits that count rate words.
     - ecc_count (counts and the mismatch flag every cycle against its own model, counts wrapped), tb_upset_ecc_count (UPSET_COUNT of group 11 and all five counts against the model, see known issues)

Review of the fixes
-------------------

The fixes of rows 28 to 38 were reviewed against the single-upset bar, the
Upset protection document, the interface specification (Corrected memory
errors, UPSET_COUNT, TMR_MISMATCH, the stuck rule of the health monitor and
the spike encoder) and the 96 MHz timing of ``make synth``. The diffs of the
pending-count and pair-sum triplets, the heartbeat mismatch, the weight
correction count, the unregistered memory and port disagreements, the rate
word count at the write-back and at the first visit after a local reset, the
conditioner settle of the stuck rule and the time tag prefix nets were read in
full, and so was the final RTL of tk_spike_enc, tk_neuron_out, tk_neuron_bank,
tk_weight_port, tk_health_mon, tk_health_ro and tk_tmr_reg. In tk_neuron_l1,
tk_neuron_l2, tk_neuron_core, tk_counters, tk_input_cond, tk_fault_watch and
tk_top only the mismatch gathering, the synchronizers, the settle flag and
their wiring were read. Each case was worked through the RTL cycle by cycle
for an upset of each changed flop, for global and local resets, host weight
writes and scrub write-backs. No fault was found in the other fixes. The
equivalence proof of the old and the new time tag was run again with Yosys on
the final text, with the triplet and synchronizer modules flattened in, and
proved all 6,329 cells with every output of the module matched. That time tag
kept a net for every prefix node, and ``make synth`` gave the counters unit,
which holds it, 2.76 ns of slack. The time tag was later written with the
language's operators. The same Yosys script proved the new module equal to the
old one (4,261 of 4,261 cells), and ``make synth`` gives the counters unit
0.79 ns with the build-only margin of ``syn/synth_margin.sdc``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 39
     - RATE_ECC_COUNT counts only the words that a visit uses, and the count word at the first visit after a local reset is left out because that visit overwrites it unused. Two other words are overwritten unused and still count: the high time of a readout with a low cycle since its last visit, which restarts at 0, and the last count at the last visit of a window, which the window count replaces. One flipped bit in either counts one correction.
     - Low
     - Corrected memory errors counts every rate word that a visit reads with a single-bit error, whether the visit uses it or overwrites it, the count word at the first visit after a local reset included. Each single upset of a stored word counts once, at the write-back of the first visit after it that takes effect, and the monitor and the model follow.
     - health_rate_unused_ecc (high times of two readouts with low cycles, last counts of two readouts at a window end, one correction each at v + 2), health_rate_reset_ecc, tb_upset_rate_ecc_reset (count words flipped before a HEALTH local reset and before a visit that a reset leaves without effect, RATE_ECC_COUNT against the model)

Review before release
---------------------

Before the release, the known issues, the upset protection document and the
design review were read against the requirements, and the RTL was read where
the protection of a group was in question. Not every plain flop group was
checked against its RTL. One fault was found by reading, and the tests below
ran on the fixed RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 40
     - The threshold copy of a layer-1 core is one plain register that the eight neurons of the core compare with in the same update cycle. One upset of it in that cycle fires every neuron of the core, or none, so it acts as up to eight false or lost spikes, and each false fire resets a voted membrane and loads the refractory count.
     - Medium
     - The copy is a triplet loaded in every cycle, like the reset value and refractory copies beside it, and its corrections count once in UPSET_COUNT of layer 1. The output neurons keep one plain copy each, because an upset there changes one spike decision.
     - neuron_core (each copy flipped in update cycles against a positive and a negative threshold and once outside, every spike, membrane and refractory count against the test's reference, one mismatch pulse per flip), neural (control upsets), tb_upset_neuron_datapath

Findings after the release
--------------------------

These faults were found after the release by working cases through the
specification, the checkers and the constraints. Each case failed before its
fix and passes after it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 41
     - HM_STATUS[191] read with PENABLE one cycle before the visit that ends a window returned the count of the window before, although its access cycle came after the visit took effect. The read was issued to the rate memory between the visit's read and its write-back.
     - Medium
     - A register read is held while its readout's visit is in cycles v to v + 2, so it takes the written-back word. The longest HM_STATUS wait grows by three cycles, to N_RO + 8, and the specification gives it.
     - health_status_window (PENABLE from v - 6 to v + 4 at window ends of readouts 188 to 191, longest waits, reads after a monitor reset), tb_hm_status_timing, the wait bound assertion in tk_health_mon_chk
   * - 42
     - A commit that lowered TIME_NOMINAL below the running count made the time tag flywheel with a cycle field above the new nominal, which wraps in the next cycle, and the counters checker stopped the run.
     - Low
     - The checker compares with the nominal that the time tag uses, three cycles after the active set, and checks that a field at or above it wraps to 0 with the second stepped in the next cycle.
     - counters_nominal, tb_nominal_lowered
   * - 43
     - rst_n asserted during an APB read, with PSEL dropped by the master in the cycle after the setup phase, left PREADY high with PSEL low before the synchronized reset acted, and the configuration checker stopped the run.
     - Low
     - The checker lets a transfer that its master cut before completion answer, or start its health or weight request, until the answer or the unit's reset, and stays strict otherwise.
     - cfg_reset_transfer (every cycle of six transfer kinds cut), tb_reset_transfer
   * - 44
     - A commit that raised the glitch width of a readout held high fired it once at the old width and again at the new one in the next cycle, as the filter equations give, and the input conditioner checker stopped the run.
     - Low
     - The checker allows pulses in two cycles in a row only where the width in force rose between them.
     - input_cond_width, tb_width_raised_high
   * - 45
     - No layout bounded the delay from readout_i, pps_i, busy_i and rst_n to their first synchronizer flops, nor the skew between the copies of a voted synchronizer, so the cycle rules of the specification from these pins had no timed basis.
     - Medium
     - The constraints limit these paths to 2.00 ns with no input delay and a 0 ns minimum, and the layout check requires the timed paths of every unit with asynchronous inputs.
     - ``make pnr`` (asynchronous path table of ``check_layout.py``), ``make synth``
   * - 46
     - The settle waiver of the Verilator lint hid an unread settle bit of any unit, and slang's arith-op-mismatch waiver hid the one-bit carry of the counters' high-part sum as well as the part-select bases it named.
     - Low
     - The settle waiver names the three bits without a reader, the sum adds a carry of the operand's width, and a second slang pass checks arith-op-mismatch in every file but the two that hold the part-select bases.
     - lint_planted (an unread settle bit, a widened carry and a bare one-bit carry planted in copies)
   * - 47
     - TIME_NOMINAL raised from 1,024 to 96,000,000 with the new value in use from the cycle after the flywheel start decision. The step decided with the old limits but subtracted the new nominal, so the cycle field read 1,280 - 96,000,000 modulo 2^27, and every later tag was one second ahead and 258 cycles behind until PPS re-acquired. A lowered nominal gave c - N_new, and the wrap flags of the first flywheel count took the new nominal alone.
     - Medium
     - The flywheel start subtracts the nominal in use, kept a cycle longer, and its wrap thresholds add the nominal in use to the limits of the next cycle.
     - tb_nominal_at_flywheel_start, counters_nominal_start (changes in use from x - 3 to x + 3), a_flywheel_start and a_flywheel_step in tk_counters_chk, the model self-test of the time tag limits
   * - 48
     - A commit from TIME_NOMINAL 96,000,000 and TIME_TOLERANCE 4,800 to 1,024 and 0, with a PPS edge in the one cycle in which the new nominal is in use with the old tolerance. The rule restarts the second because c >= N - T, but the shortest period was taken modulo 2^28, so the edge counted as early and the tag stayed a second behind.
     - Medium
     - The shortest period and the shortest period less one are clamped at zero where the tolerance reaches or exceeds the nominal.
     - tb_tolerance_above_nominal, counters_nominal_start (edges in the cycle of the split limits)
   * - 49
     - WD_TIMEOUT of a silent unit changed from 64 to 4,096 with the new value held from silent cycle 64. The watch decided from a flag set against the timeout of the cycle before, so it reset the unit at once, where the new timeout applies from the cycle after it is written. A lowered timeout acted a cycle late.
     - Medium
     - The watch compares its silent count with the timeout held in the present cycle, and the expiry flag is gone.
     - fault_wd_change (44 changes around the timeout), a_progress and a_no_early_reset in tk_fault_watch_chk, the watchdog_progress proof
   * - 50
     - A tower delay changed from 0 to 5 gave a one-cycle unknown dropout, and from 5 to 0 gave the state of five cycles earlier, because the tap was decoded from the delay of the cycle before while the line took the present state.
     - Low
     - The tower delay selects its tap with the delay of the present cycle, like the tile delay, and its checker expects the rule in every cycle.
     - coinc_delay_change, a_aligned in tk_tower_delay_chk

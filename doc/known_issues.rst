Known issues

Each entry names a test, target, figure or design weakness that does not
meet the requirements in full, or a limit of the verification, with its
reason. No entry is a failing test, data corruption, hang or missing feature.
Tests listed here stay in the suite, and ``dv/known_failures.txt`` names any
failing ones so that ``make test`` reports them apart. The limits in the last
section need more than one upset within a stated time, which is beyond the
single-upset bar of the requirements.

Design
------

- Local resets of COUNT that come more often than the PPS period keep the time tag from re-acquiring PPS while it flywheels, because each reset clears the spacing measurement.
- A stopped time base silences TRIGGER as well as COUNT, because the trigger's beat checks that the time base moves.
- The link receiver's hunt history is not triplicated, so an upset can delay a lock by one frame, with the tower unknown meanwhile.
- A byte slip of a locked link is recovered within 42 cycles of the first frame at the new alignment, because lock must first drop after four discarded frames. The 32-cycle relock bound holds from the first clean frame after the loss.
- Synthesis builds the reset gate in front of the three copies of a voted synchronizer (``busy_i`` and ``pps_i``) once, so their first flops share one net. A transient in that gate reaches all three copies, and acts as at most one false or lost edge of the input.
- The calorimeter flags of a tower are formed with the thresholds in force when its state enters the tower delay, while the specification can be read as forming them on the delayed state. The two differ only in the cycles between a threshold word reading new and the flush of its commit, while the commit inhibits windows. This was found by reading, and no test compares the flags in those cycles.
- A tile whose two readouts both fail is unavailable, so a track in a tower that it vetoes carries UNKNOWN_VETO and no TRACK_CLEAR. Under the reset configuration engine 0 then does not fire and POLICY bit 1 vetoes the event, so those gammas are lost. With the reset veto map a failed tile costs about one gamma in 16 where the gammas spread evenly over the towers, which is below the 97 % acceptance target. An engine that requires TRACK and forbids TRACK_VETOED, with POLICY bit 1 clear, keeps them and flags them UNKNOWN_VETO, as the programmable policy of the requirements allows. The acceptance cases put their stuck readouts on eight different tiles, and no case was run with a failed tile under either configuration.

Verification
------------

- The hardening made after the first review of the upset protection (the coded weight copy, the log walks, the corrected-error counts, and the triplets of the rate memory writes, the TMR_MISMATCH flag, the link error counters, the periodic pulse, the spike drop count, the neuron state, the neuron update datapath, the accumulators and the parameter copies) was reviewed in two halves with the RTL open (design review rows 28 to 38), and the fixes of those findings were reviewed once more (row 39). The changed files were read in full, except tk_trigger, tk_cfg, tk_cfg_regs, tk_top and tk_defs.vh, of which only the changed lines and the logic around them were read. The review of the fixes ran unit tests of the health monitor only, and checked the neural, spike encoder and counters fixes by reading.
- The specification does not say whether the word held on the stream may be taken while the event output is in local reset. The cases raise TREADY from the first cycle after the reset only.
- The first reads after local resets of LINK, HEALTH and COUNT are checked for PSLVERR, not for their data or wait states, and no top-level case drives a link byte or a readout edge in the first cycle after the global reset.
- No test flips a count word at the first visits of a HEALTH local reset that starts before cycle g + 259, which take the rate words as after the global reset and count nothing.
- No unit test flips the triplets that hold the high part plus one of the wide counters and of the fault manager's window timer.
- The unbounded trigger proofs run at a queue depth of 8, L from 12 to 20 and W from 1 to 5, and the bounded ones for 32 cycles at L = 20 and W = 1, which reach full occupancy (7 of 8 entries). The shipped depth of 128 and L above 20 are covered by simulation only (the trigger unit tests, ``tb_min_spacing``, ``formal_props_teamsim``) and by the checker assertions.
- The trigger proofs leave out upsets in the in-flight queue and changes of L or W while events are in flight, to keep the state space small.
- The watchdog proof holds the timeout constant through a run and leaves out a timeout of 0 (which acts as 1), to keep the proof unbounded.
- No 32-bit event or class counter wraps in simulation time, because that takes 2^32 events. Counter wrap is tested by near-wrap values written into all three copies in the ``counters`` unit test. At the top level ``tb_counter_wrap`` wraps the 16-bit time base and the prescale counts under ``make test-long`` only, while in ``make test`` ``tb_upset_100k`` decides events across the time base wrap and ``tb_prescale`` brings the prescale counts round.
- Mutants M06, M24, M25 and M45 are proved equivalent by SymbiYosys miters, where the requirements name eqy or mcy. eqy proofs of M06, M24 and M25 (``dv/mutants/equiv/*.eqy``) pass, and fail on a different, observable one-line change. They take 9 s to 198 s on one core against 2 s to 19 s for the miters, so the mutant run keeps the miters to hold the CI time. The eqy proof of M45 did not decide the partition of ``commit_busy_o`` within 900 s, against 264 s for its miter, so M45 has no eqy proof.
- The mutant equivalence proofs run at the proof size. Rows whose text occurs more than once in their file (now M45 only) are found by their line number alone, so an edit above such a row must correct its number. The draw can pick a line inside a constant function, which makes a weak mutant.
- The top-level upset cases reach triplet copies, memory arrays and three plain registers that ``dv/tb/tb.vlt`` makes public (the decoded row and the coded copy of every weight bank, and the message queue slots). The other unprotected groups of ``doc/upsets.rst`` are not upset at the top level, because the testbench cannot deposit into a flop that is not public under Verilator.
- The decoded row flips of ``tb_upset_weight_writeback`` fall in quiet spans with no spike, so the change of one tick's sums that an upset of this unprotected register can make is not checked at the top level. Its flips of the decoded row and the coded copy are timed by the design's own write-back load and port capture strobes, because the specification gives no cycle for either. A strobe in a wrong cycle would move the flip, and only a changed count or read-back would show it.
- The testbench applies upsets, forced words and heartbeat levels in a slot 2 ns after the rising edge, which gives the same cycle in Verilator and in the team's simulator. Of the cases with ``hb`` lines only ``tb_local_reset_count`` was run in the team's simulator to show it, and ``tb_upset_log_walk`` was not run there again.
- The long upset runs (``tb_upset_100k`` and ``tb_upset_2M``) check decisions, messages, counters, read-backs and PREADY, but not UPSET_COUNT, because the testbench does not count their upsets by unit group. The shorter ``tb_upset_*`` cases check every group's count.
- The coincidence unit, trigger, link group, counters, event output and input conditioner gather their triplet mismatches without a register, so ``tb_upset_mismatch`` flips the mismatch triplets of the configuration unit, health monitor, spike encoder, both neuron layers and fault manager only.
- The model refuses a setup commit of HM_WINDOW that can take effect after the sweep counter has passed the new window, because the phase of the rate windows then depends on the cycle of the flush, which the model does not track. The upset cases commit the health words first for this reason.
- The trigger takes a head word that reaches the head register already past its due cycle out one cycle after it arrives. This cannot happen while the time base and the queue follow their proved invariants, and no test reaches it.
- The upset cases let an HM_STATUS read wait up to 1,024 cycles for PREADY, looser than the N_RO + 8 cycles of the specification. The wait assertion of the health monitor's checker holds every HM_STATUS read of every top-level run to the specification's bound.
- No top-level case has a mask request withdrawn at a sweep end or cleared by a monitor reset before a sequence takes it. The model follows that rule, and only its self-test checks it.
- The case generator leaves out a dead-run snapshot where it would meet another timed access or a local reset, where two edges are under 12 cycles apart, and in ``periodic_setup``, whose dead runs are relative to a commit.
- The model refuses a window that closes during a trigger reset, because the specification leaves it open. It takes HM_WINDOW and the health thresholds from the cycle after the flush, and ``busy_i`` covers the mask updates after the safe load of ``tb_safe_mode`` for that reason.
- QUEUE_ECC_COUNT, FLIGHT_ECC_COUNT, FAULT_ECC_COUNT and MASKLOG_ECC_COUNT are read at the top level only by ``tb_upset_queue_ecc``, ``tb_upset_flight_ecc`` and ``tb_upset_log_walk``, and the corrected rows of NN_ECC_COUNT after planted errors only by ``tb_upset_weight_writeback``. Their expected values are the numbers of single flips that each case places, counted in the case file, because the model does not compute these counts. RATE_ECC_COUNT (in ``tb_upset_rate_ecc``, ``tb_upset_rate_ecc_reset`` and ``tb_upset_ecc_count``) and the uncorrectable rows of NN_ECC_COUNT (in the ``tb_weights_uncorr_*`` cases) come from the model. The corrected-word pulses are checked cycle by cycle in ``leaf_log_fifo``, ``fault_mgr``, ``evt_out_upset`` and ``trigger_upset``, per visit in ``health_mon``, and the register reads in ``cfg_regs``.
- The ``tb_weights_uncorr_*`` cases read NN_INVALID 98 cycles after the NN_WCMD write of a rewrite starts, because the bus is busy with the write, so the edge at which NN_INVALID clears after the rewrite of the last marked row is not read at the top level. The step of the corrected half of NN_ECC_COUNT is checked by the model's self-test only.
- The fault and mask log walks meet random pushes, pops and bit flips only in ``leaf_log_fifo``. The ``fault_mgr`` and ``health_mon`` tests flip log entries in directed cases.
- No top-level case raises CFG_ECC, WEIGHT_ECC or FLIGHT_ECC together with a watchdog fault, so the mixed order of the fault log is tested only in the ``fault_mgr`` unit test, which raises all sources in one cycle.
- The stuck-state hooks and ``force_cfg`` turn every assertion off for a few cycles around a deposit, because the triplet checkers see three copies change with no load.
- Every top-level simulator still forces the two heartbeat vectors of ``tk_top`` for the ``hb`` lines, because each unit drives its heartbeat from its own logic and the testbench cannot hold it otherwise. The force logic stays on those two nets, and a second simulator for the cases with ``hb`` lines would cost more to build than it saves.
- An upset that the testbench writes through VPI reaches the logic behind a triplet copy only because it is written 2 ns after the rising edge, before the falling edge at which Verilator evaluates the copies. A VPI write into a copy at the falling edge or after it is missed in part, and nothing reports it.
- Messages placed relative to a commit are exact only without ``pps_i`` pulses and within the first second, because the model takes the time tag from ELAPSED there.
- The constant function of ``tk_crc32.v`` has no row in ``dv/coverage/exclusions.tsv``, so its six lines, which run at elaboration only, count as missed in the line figure of ``make coverage``.
- Verilator places line points in procedural code only, so continuous assignments (``tk_top.v``, the SEC-DED coders, the CRC step) are outside the coverage figures.

Implementation
--------------

- CI on 2 cores misses the half-hour aim of the requirements and depends on the load of the machine. A ``.ci/run`` of commit bb70e79 in a fresh clone with an empty ``HOME`` under ``taskset -c 0,1`` passed in 3,598 s (60 minutes), while ``make test-long`` used four other cores for its first 35 minutes. It spent 1,318 s on the simulator builds, 52 s of lint and 112 s of proofs beside the tests, 1,526 s on the tests (226 passed), 5 s on the coverage report and 744 s on the mutants. A run of commit 02763c5 with the long run beside it for 17 minutes took 3,176 s, so the two figures were not measured under the same load. The builds and the tests are most of the time, so a larger margin needs fewer simulator builds or shorter cases. No 8-core run of that commit was timed.
- Synthesis builds an adder or incrementer written with ``+`` as a ripple chain of about 0.3 ns a bit at the slow corner wherever its own estimate lets it, so wide sums needed a register stage or a setting. Counters over 16 bits take their high part plus one from triplets built over two cycles, and so does the fault manager's window timer. The paths into the time tag's triplets are built with a 2.00 ns tighter limit (``set_max_delay`` in ``syn/synth_margin.sdc``), which the synthesis script drops before the reports. That limit names the time tag's registers, so it must follow a rename. Without it the counters unit missed the clock by 0.72 ns in ``make synth``.
- The neuron update keeps one net with a ``keep`` attribute (``sum_leaked`` in ``tk_neuron_update.v``), because synthesis otherwise moves the membrane clear onto the adder operand and layer 1 missed the clock by 0.87 ns and layer 2 by 1.24 ns in ``make synth``. The triplicated register keeps its three copies the same way, because synthesis merges equal registers.
- The fault manager compares the timeouts of a cycle with the room left in the low bits of WD_RESETS by halves (``enough_units`` in ``tk_fault_mgr.v``), a threshold compare written out for timing with ``+``, ``>=`` and ``==`` on the halves. It was kept as it is.
- The double-error flag pair of the shadow set has no ``keep`` attribute, and the synthesis check counts only the copies of the triplicated register, so a synthesis that merged the pair would pass ``make synth`` unnoticed.
- The slack that ``make synth`` reports is timed before placement at ideal clocks with wires taken from the die area, which differs path by path from the estimate that synthesis builds for. The synthesis margin of ``syn/synth_margin.sdc`` covers that difference, and a unit's figure can still move by a few tenths of a nanosecond when other RTL changes.
- tk_health_mon (54,937 cells at full size), tk_neuron_l2 (45,234), tk_coinc (79,069), tk_cfg (115,654) and tk_neuron_l1 (216,849) are over the 40,000 cells up to which a unit is laid out whole, so they are laid out at the proof size only. These counts were taken by ``make unit-sizes`` on commit fa3d561, before the hardening, and were not taken again. tk_counters has 41,269 cells at full size in ``make pnr`` on commit 83f17e4 and is still laid out whole. The rate memory (tk_health_rate) is laid out alone at full size, so that its two-port macros are placed.
- ``make gates-tb`` runs the short case by default, whose 1,466 cycles took 876 s of simulation on commit 83f17e4. The smoke case takes about an hour at gate level and was not run. Each routed upset run flips 250 copies, so most copies of tk_counters and tk_cfg are not flipped in one run.
- KLayout DRC and LVS of the merged GDS have not been run. The rule checks are the router's and the flow's final check.
- The layout is made unit by unit, so paths between units and the glue of tk_top with its voted reset synchronizers are timed only before placement by ``make synth``.
- In units with macros the equivalence check runs without the synthesis-stage hints, because the stage files leave the macros undefined.
- The equivalence check of ``make equiv`` takes a plain register as equal to a voted triplet, because it matches registers by their sequential behaviour. It passed on the neuron units with layouts of commit 22c5ec1, which lack the accumulator and parameter copy triplets of the RTL it was compared with, so it cannot show a triplet lost in synthesis or layout. Only the synthesis count of triplicated bits and the routed upset runs of ``make gates`` can.
- The fast-corner hold slack of tk_counters is 0.191 ns in ``make pnr`` on the RTL of commit b384b45, under the 0.2 ns that the layout notes aim at but positive, so the layout check passes it.
- The input and output delays of the ports (3.10 ns maximum, and 0.50 ns minimum at the inputs and -0.50 ns at the outputs) are an assumed budget, because the integrating system has not given one.
- At gate level the netlist shell ties masks, heartbeats and unit resets to idle, so the mask timing, local reset and stuck-state cases cannot run on the netlist.

Limits beyond the single-upset bar
----------------------------------

- A deadtime count corrupted in all three copies, as upsets of one bit in two copies within one cycle leave it, keeps the trigger dead until its watchdog timeout plus 16 cycles, because the trigger holds an illegal state until its local reset.
- A time tag whose count and cycle field disagree (upsets in two copies of one triplet within one cycle) cannot be repaired by a local reset of COUNT, which resets repeatedly until safe mode. Only a global reset recovers it, because the time tag survives local resets.
- The ``busy_i`` and ``pps_i`` synchronizer copies are not refreshed from their vote, so upsets in two copies within two cycles pass. This is outside the single-upset bar.
- Two upsets in one shadow word within one scrub sweep (1,792 cycles when idle) are uncorrectable and lead to a safe load, and two upsets in one copy-pipeline triplet in one cycle can load a wrong active word that CFG_CRC, taken from the read-back, does not see. These are the residual limits of the shadow set and the copy.
- Two upsets in one queued message word before it is sent make that word undefined, and the message carries QUEUE_UNCORR. The message queue is not scrubbed, because a message waits at most for TREADY.
- Two upsets in one fault-log or mask-log entry within one walk of its log (32 cycles while no entry is written) make the entry uncorrectable, and it reads with bit 30 of its head register set. This is the residual limit of the logs.
- Two upsets in one weight row within one scrub period of the row make it uncorrectable. It raises WEIGHT_ECC and then contributes nothing to the sums, and its core or output neuron stays invalid until the host rewrites the row.
- Two upsets in one rate memory word within one sweep (256 cycles) make the word uncorrectable at the next visit of its readout. That readout's count then restarts in an incomplete window, or its last count is taken as 0 or its high time as the specification gives, with no flag.
- Two upsets in one in-flight entry while it waits make the entry uncorrectable, and its event is decided DEAD, early, when it reaches the head of the queue, with a FLIGHT_ECC fault.
- The head register of the in-flight queue is loaded from the head entry's slot in every cycle. An upset of that register while the slot already holds a corrected error makes the head word uncorrectable for one cycle, and a FLIGHT_ECC fault is logged. The event stays in the queue and is decided at its own t0 + L from the slot, which still corrects, unless that cycle is the one in which it leaves the queue, when it is decided DEAD at t0 + L. Neither outcome is the early DEAD decision of the line above. ``trigger_upset`` keeps its upsets clear of this case, and a probe on a copy of its testbench showed both outcomes.
- Upsets of one bit in two copies of a link error counter within one cycle leave the count wrong until the link group is reset, and the same in the periodic pulse count, its flags or the decoded period shifts every later periodic pulse until the next host commit or safe load.
- Upsets of one bit in two copies of any other triplet within one cycle (a membrane, refractory count or counter, for example) leave its voted value wrong, because the copies refresh from the vote. The error stays for as long as the register keeps the value.

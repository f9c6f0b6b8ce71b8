Known issues
============

Each entry names a test, target, figure or design weakness that does not yet
meet the requirements, with its reason. Tests listed here stay in the suite,
and ``dv/known_failures.txt`` names the failing ones so that ``make test`` and
``make formal`` report them apart.

Verification
------------

- The unbounded trigger proofs ``flight_code``, ``flight_fifo`` and ``decision_latency`` (queue never full at any occupancy, one decision at t0 + L for any L and W) are undecided at the shipped queue depth of 128, because the solver had not finished after ten minutes per part. They pass on copies of the trigger with 8 and 32 entries, which is no proof of the product, and stay in ``make formal`` as known failures, stopped after 180 s.
- The bounded trigger proofs are shallow, because each takes three to five minutes on one core. ``flight_fifo_bmc`` runs 120 cycles (about 60 of 128 entries) and ``decision_latency_bmc`` 100 cycles (the first two decisions, L = 96, W = 1). Full occupancy and other L and W are shown by simulation (``trigger_latency``, ``tb_min_spacing``, ``formal_props_teamsim``) and the checker assertions only.
- The trigger proofs leave out upsets in the in-flight queue and changes of L or W while events are in flight, to keep the state space small.
- The watchdog proof holds the timeout constant through a run and leaves out a timeout of 0 (which acts as 1), to keep the proof unbounded.
- No 32-bit event or class counter wraps in simulation time, because that takes 2^32 events. Counter wrap is tested by near-wrap values written into all three copies in the ``counters`` unit test, and ``tb_counter_wrap`` wraps the 16-bit time base and the prescale counts.
- Mutants M06 and M25 survive their tests and are listed in ``dv/known_failures.txt``. Each changes the reset value of a register that is never read before it is loaded (the stretchers and the readout synchronizer reset with it), so they look equivalent at their unit's ports, but their eqy proofs did not close because eqy splits the design at the matched registers.
- Mutants M16 and M24 are waived in ``dv/mutants/waivers.txt``, the two waivers the table allows, as equivalent by reading of the RTL. No eqy proof of either has run.
- The mutant runner counts any test run that exits non-zero as a kill, so a make error that prints no build failure line would count as one. Verilator and C++ build failures and missing make files count as no build.
- A full ``.ci/run`` took 24 minutes on 8 cores and has not been timed on 2 cores. On 2 cores the Icarus compile and smoke case alone take over 13 minutes and the tests about three quarters of their 8-core processor time per core, so about an hour is expected.
- The heartbeats from each unit's own control, the counters unit as a watched unit and the shadow scrubber change the architecture, and no design review by reviewers outside the design has been held for them.
- Verilator places line points in procedural code only, so continuous assignments (``tk_top.v``, the SEC-DED coders, the CRC step) are outside the coverage figures.
- Three lines and 13 branches of the shipped RTL are not reached by any test (lines in the fault manager, the health monitor and the weight port), because no case drives those corner conditions. ``make coverage`` lists them in ``build/coverage/missed.txt``.
- Only the smoke case runs at the top level under Icarus, because Icarus runs the full block at 9 to 20 cycles per second and the model writes event files for the full-size block only.
- The top-level stuck-state cases check the start of each local reset to within three cycles, because the beat phase of a unit at the moment of the deposit is not visible at the ports.
- The model refuses windows around a reset of the link group and windows open when a conditioner reset starts, so their unknown flags are checked in the unit tests only.
- No case crosses a WD_WINDOW period boundary with resets on both sides, because the specification does not give the phase of the period timer.
- The model does not follow the pending spike counts through a spike encoder reset, and the top level does not check what a health monitor reset does to classification, the mask log and HM_STATUS, because those cases avoid the affected readouts and ticks. The unit tests cover both.
- No top-level case raises CFG_ECC, CFG_CRC, WEIGHT_ECC or FLIGHT_ECC together with a watchdog fault, so the mixed order of the fault log is tested only in the ``fault_mgr`` unit test, which raises all 17 sources in one cycle.
- The specification does not give the cycle of the SAFE_MODE log entry, so ``tb_safe_mode`` checks its time tag within 16 cycles of the first copy cycle.
- The specification does not say which cycle's HM_WINDOW ends a health window at a commit that changes it, so the model refuses such cases.
- The CFG_CRC detection delay is not specified to the cycle, so ``tb_safe_load`` places its safe sequence relative to COMMIT_TIME rather than predicting it.
- The older top-level cases check dead cycles only as totals between the origin and final snapshots, so a dead run off by one cycle passes them. The commit and watchdog cases use timed snapshots.
- The stuck-state hooks and ``force_cfg`` turn every assertion off for a few cycles around a deposit, because the triplet checkers see three copies change with no load.
- The ``ctl`` upset kind picks triplets by instance name, so a rename shrinks its pool without a warning, and only an empty pool fails the test.
- Messages placed relative to a commit are exact only without ``pps_i`` pulses and within the first second, because the model takes the time tag from ELAPSED there.

Design
------

- A single upset in the trigger's per-stage uncorrectable flags (``s1_uncorr_reg`` to ``s3_uncorr_reg``) decides a good event DEAD, because these pipeline flags are single flops.
- A single upset in a synchronizer flop of ``pps_i`` makes a false PPS edge, and one of ``busy_i`` miscounts one cycle as dead or live, because synchronizer flops cannot be voted before the edge is known.
- The fault log and mask log entries are stored without protection, so an upset can corrupt a logged time tag, unit or cause.
- A deadtime count corrupted in all three copies keeps the trigger dead until its watchdog timeout plus 16 cycles, because the trigger holds an illegal state until its local reset.
- A time tag whose count and cycle field disagree (an upset in two copies) cannot be repaired by a local reset of COUNT, which resets repeatedly until safe mode. Only a global reset recovers it, because the time tag survives local resets.
- Local resets of COUNT that come more often than the PPS period keep the time tag from re-acquiring PPS while it flywheels, because each reset clears the spacing measurement.
- A stopped time base silences TRIGGER as well as COUNT, because the trigger's beat checks that the time base moves.
- The link receiver's lock state (lock flag, lock slot, expected sequence, discard count) is not triplicated, so an upset can drop lock and leave the tower unknown for a few frames with no fault logged.
- The health monitor's hot and dead flags, pre-counters, visit pipeline and rate RAM are not hardened, so an upset can stage a false mask bit and mask a readout for up to one rate window.
- The weight bank's port registers and scrub slot are single flops, so an upset can write a stale or misplaced row that passes ECC and stays wrong until the host rewrites it.
- The per-tick flag registers of layer 1 and layer 2 are single flops, so an upset can mark one tick NEURAL_HELD or WEIGHT_UNCORR, which the degradation policy may veto.
- The queue pointers of the tower delays are not triplicated, because their voter missed the clock, so an upset can lose or replay tower states until the next flush or coincidence reset.
- An upset in the configuration copy pipeline (``decode_index``, ``load_*``, the shadow read data) during a commit can load one wrong active word without a CRC fault, because the copy CRC is taken from the read-back of the loaded word.
- An upset of the shadow read-valid flag during a host shadow read leaves PREADY low until the next commit read or a CFG local reset, and the CFG heartbeat continues, because every state stays legal.
- An upset in the APB slave's state register can start a spurious health or weight request, because the slave's state is a single register.
- Two upsets in one shadow word within one scrub sweep (1,792 cycles when idle) are uncorrectable and lead to a safe load. This is the residual limit of the SEC-DED shadow set.
- A tick sequencer or health sweep that leaves step runs at the wrong phase for a whole WD_TIMEOUT before its reset. Neural ticks are flagged NEURAL_HELD meanwhile, but health visits read the wrong readouts.
- The mismatch outputs of the triplets added in this design are not counted in a register, so corrected upsets in them are not visible to software.
- A byte slip of a locked link is recovered within 42 cycles of the first frame at the new alignment, because lock must first drop after four discarded frames. The 32-cycle relock bound holds from the first clean frame after the loss.

Implementation
--------------

- The full-size design misses the clock before placement. ``make synth`` on the present RTL gave -0.21 ns at 10.42 ns at the slow corner (8 endpoints, -1.64 ns in total), on paths from configuration word 0 through the tower delay queues of tk_coinc. Two rounds of RTL fixes (the time tag step check, the calibration period decode and the message CRC select) removed -1.86 ns in tk_counters, -0.91 ns on the calibration period of tk_coinc and -1.07 ns in tk_evt_out. A third change, a registered tower delay decode, gave -0.32 ns in the same place and was taken back.
- ``make pnr``, ``make equiv``, ``make gates-xstart`` and ``make gates-upset`` were last run on the design before those three timing fixes, so the layout figures in the README are for that design.
- The layout is made unit by unit at the proof size (tk_health_mon at full size), because the full block is about 545,000 cells. Paths between units and the glue of tk_top with its voted reset synchronizers are timed only before placement by ``make synth``.
- Hold slack is under the 0.2 ns repair margin at the fast corner in all 12 unit layouts (0.137 ns in tk_neuron_l1 at the least) and in tk_health_mon at the slow corner (0.173 ns), though none is negative, because hold repair stops at zero slack.
- The top-level smoke case has not been run on the netlist of the present design, because it takes about an hour at 2 cycles per second (``make gates-tb``). It passed on the netlist before this release's heartbeats, shadow scrubber and further triplicated registers.
- At gate level the netlist shell ties masks, heartbeats and unit resets to idle, so the mask timing, local reset and stuck-state cases cannot run on the netlist.
- The single-copy upset check of routed netlists runs per unit on random inputs against the RTL, not as the top-level ``tb_upset`` case against the model, because routed netlists exist only per unit.
- In units with macros the equivalence check runs without the synthesis-stage hints, because the stage files leave the macros undefined. Every proof passed without them.
- KLayout DRC and LVS of the merged GDS have not been run. The rule checks are the router's and the flow's final check.
- The two-million-cycle upset run and the 1,250-event acceptance run (``make test-long``) were last run on the design before this release's heartbeats, scrubber and hardening changes.
- The input and output delays of the ports (3.10 ns maximum, 0.50 ns minimum) are an assumed budget, because the integrating system has not given one.
- The testbench's design walk (``dv/tb/tb_vpi.c``) holds 131,072 scopes, so a much larger design would overflow it. Gate-level netlists skip the cells for this reason.

Known issues
============

Each entry names a test, target, figure or design weakness that does not yet
meet the requirements, with its reason. Tests listed here stay in the suite,
and ``dv/known_failures.txt`` names the failing ones so that ``make test``
reports them apart. The entries marked *blocking* keep the block from release.

Design
------

- *Blocking.* Single upsets in the unprotected data pipelines can change a decision, a message or a count without a flag: the readout synchronizers and filters, the evaluated link fields, the tile and tower delay lines, the stretchers and condition stage, the window's t0 and summary registers, the spike encoder and neuron datapaths, the message records and output registers, and the ``busy_i`` and ``pps_i`` synchronizers. ``doc/upsets.rst`` lists each group with its effect, because triplicating the datapaths was not part of this design.
- *Blocking.* The check pipeline of the configuration unit (``tk_cfg_check``) is held in single flops, so one upset can refuse a good host commit or let an out-of-range word that the host wrote pass into the active set.
- *Blocking.* An upset in ``s_apb_prdata``, NN_RDATA or NN_WSTATUS returns one wrong APB read, and one in the shadow's ``rd_single_o`` or a unit's mismatch register makes CFG_ECC or UPSET_COUNT off by one, because these output registers are single flops.
- An upset in ``bypass_reg`` of the rate memory wrapper at the first visit of a readout after a health monitor reset, when the sweep parity check is off, can feed a record of another readout whose index differs in three or more bits past the code. Every other case is caught by the index and parity checks.
- A deadtime count corrupted in all three copies keeps the trigger dead until its watchdog timeout plus 16 cycles, because the trigger holds an illegal state until its local reset.
- A time tag whose count and cycle field disagree (an upset in two copies) cannot be repaired by a local reset of COUNT, which resets repeatedly until safe mode. Only a global reset recovers it, because the time tag survives local resets.
- Local resets of COUNT that come more often than the PPS period keep the time tag from re-acquiring PPS while it flywheels, because each reset clears the spacing measurement.
- A stopped time base silences TRIGGER as well as COUNT, because the trigger's beat checks that the time base moves.
- The link receiver's lock state (lock flag, lock slot, expected sequence, discard count) is not triplicated, so an upset can drop lock and leave the tower unknown for a few frames with no fault logged.
- Two upsets in one shadow word within one scrub sweep (1,792 cycles when idle) are uncorrectable and lead to a safe load, and two upsets in one copy-pipeline triplet in one cycle can load a wrong active word that CFG_CRC, taken from the read-back, does not see. These are the residual limits of the shadow set and the copy.
- A byte slip of a locked link is recovered within 42 cycles of the first frame at the new alignment, because lock must first drop after four discarded frames. The 32-cycle relock bound holds from the first clean frame after the loss.

Verification
------------

- ``tb_flush_phases`` fails: in message 71, word 4 reads 0x00010001 where the model expects 0x00050005. The neural path and the model disagree on a tick held at one flush phase, and the case has not yet been traced to either side.
- ``tb_upset_logs`` and ``tb_upset_health`` fail on UPSET_COUNT of HEALTH (group 2), which grows by 19,962 and 739 where the model expects 1,681 and 731. The health monitor counts every rate word that a visit corrects or rejects in its group, while the specification counts triplet disagreements only. The specification and the RTL must be brought together. Every other check of both cases passes up to that point.
- ``tb_smoke_teamsim`` fails: assertion ``a_age_next`` of the tower delay checker fires from the random two-state start in the simulator. It has not yet been traced to the checker or the design, and the case passes under Verilator.
- ``make test-long`` was started on this release but had not finished at the time of writing. The two-million-cycle upset run (with the upsets by name pattern into the hardened groups added) and the 1,250-event acceptance run have no figures on this release. ``tb_smoke_icarus`` passed in it, in 1,037 s.
- The unbounded trigger proofs run at a queue depth of 8, L from 12 to 20 and W from 1 to 5, and the bounded ones for 32 cycles at L = 20 and W = 1, which reach full occupancy (7 of 8 entries). The shipped depth of 128 and L above 20 are covered by simulation only (the trigger unit tests, ``tb_min_spacing``, ``formal_props_teamsim``) and by the checker assertions.
- The trigger proofs leave out upsets in the in-flight queue and changes of L or W while events are in flight, to keep the state space small.
- The watchdog proof holds the timeout constant through a run and leaves out a timeout of 0 (which acts as 1), to keep the proof unbounded.
- No 32-bit event or class counter wraps in simulation time, because that takes 2^32 events. Counter wrap is tested by near-wrap values written into all three copies in the ``counters`` unit test, and ``tb_counter_wrap`` wraps the 16-bit time base and the prescale counts.
- The mutant equivalence proofs run at the proof size. Rows whose text occurs more than once in their file (M05, M08, M10, M14) are found by their line number alone, so an edit above them must correct that number. The draw can pick a line inside a constant function, which makes a weak mutant.
- The top-level upset cases reach only triplet copies and memory arrays, because the testbench cannot deposit into plain flops under Verilator. The unprotected groups of ``doc/upsets.rst`` are therefore not upset at the top level.
- ``neural`` with seed 3 (``make test-neural`` with ``+seed=3``, not in ``make test``) fails its spike drop-count check by one drop, which is thought to be the three-cycle lag of the count at the check but has not been shown.
- The HM_STATUS reads of the upset cases may wait up to 1,024 cycles, a bound the testbench chose because the specification gives none.
- The case generator leaves out a dead-run snapshot where it would meet another timed access or a local reset, where two edges are under 12 cycles apart, and in ``periodic_setup``, whose dead runs are relative to a commit.
- The model refuses a hit in the tick where a spike encoder reset's settle time ends and a window that closes during a trigger reset, because the specification leaves both open. It takes HM_WINDOW and the health thresholds from the cycle after the flush, and ``busy_i`` covers the mask updates after the safe load of ``tb_safe_mode`` for that reason.
- No top-level case raises CFG_ECC, WEIGHT_ECC or FLIGHT_ECC together with a watchdog fault, so the mixed order of the fault log is tested only in the ``fault_mgr`` unit test, which raises all sources in one cycle.
- The stuck-state hooks and ``force_cfg`` turn every assertion off for a few cycles around a deposit, because the triplet checkers see three copies change with no load.
- Messages placed relative to a commit are exact only without ``pps_i`` pulses and within the first second, because the model takes the time tag from ELAPSED there.
- Verilator places line points in procedural code only, so continuous assignments (``tk_top.v``, the SEC-DED coders, the CRC step) are outside the coverage figures.
- The hardening of this release (the triplicated APB slave, copy pipeline, trigger stages, health monitor and neural control, the coded logs and rate words, the rebuilt tower delay and the upset counts) changes the architecture, and no review of it by reviewers outside the design has been held.

Implementation
--------------

- The full-size design misses the clock before placement. ``make synth`` gave -0.04 ns at 10.42 ns at the slow corner (3 endpoints, -0.13 ns in total), on the window timer of the fault manager, and tk_health_mon (+0.24 ns) and tk_cfg (+0.29 ns) are under 0.3 ns. Two rounds of RTL fixes were made in this release: the rebuilt tower delay, prefix-tree time tag adders and a balanced CRC step closed the earlier paths, and the registered log head took the APB read of the fault log from -0.44 ns to +0.24 ns. The window timer path arrived with the hardening of the fault manager and has not been fixed.
- The Icarus top-level case ``tb_short_icarus`` is over the 3-minute target. Its compile takes 20 s and its run 265 s of processor time, measured on a busy machine, and it took 508 s of wall time in the CI run. The compile was cut from about 500 s by faster SEC-DED mask functions and flat generate loops in the active set, and the run of 2,036 cycles is now most of the time.
- A full ``.ci/run`` took about 57 minutes on 8 cores with ``make test-long`` beside it, of which ``make test`` took 49 minutes (the seven trigger unit tests about 11 minutes each). It has not been timed on 2 cores, where it would take well over the two hours that CI allows, by the processor time of the 8-core run.
- The tk_coinc unit is 78,682 cells at full size, over the 40,000 cells up to which a unit is laid out whole, because its delay lines hold about 24,000 flip-flops. It is laid out at the proof size only.
- Of the units set to full size, only tk_input_cond, tk_link_rx, tk_counters and tk_evt_out have been laid out and proved equal to their RTL at full size. tk_spike_enc, tk_neuron_l2, tk_trigger, tk_fault_mgr and tk_health_mon are set to full size but their layouts and equivalence proofs were not run on this release, and the other units' layouts were made on the design before this release.
- The four full-size layouts have fast-corner hold slack under the 0.2 ns repair margin, though none is negative, because hold repair stops at zero slack.
- ``make gates-tb``, ``make gates-xstart`` and ``make gates-upset`` were not run on this release, because the layouts they read were not rerun.
- KLayout DRC and LVS of the merged GDS have not been run. The rule checks are the router's and the flow's final check.
- The layout is made unit by unit, so paths between units and the glue of tk_top with its voted reset synchronizers are timed only before placement by ``make synth``.
- In units with macros the equivalence check runs without the synthesis-stage hints, because the stage files leave the macros undefined.
- The input and output delays of the ports (3.10 ns maximum, 0.50 ns minimum) are an assumed budget, because the integrating system has not given one.
- The testbench's design walk (``dv/tb/tb_vpi.c``) holds 131,072 scopes, so a much larger design would overflow it. Gate-level netlists skip the cells for this reason.
- At gate level the netlist shell ties masks, heartbeats and unit resets to idle, so the mask timing, local reset and stuck-state cases cannot run on the netlist.

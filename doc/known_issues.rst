Known issues
============

Each entry names a test, target, figure or design weakness that does not yet
meet the requirements, with its reason. Tests listed here stay in the suite,
and ``dv/known_failures.txt`` names the failing ones so that ``make test``
reports them apart. The entries marked *blocking* keep the block from release.

Design
------

- *Blocking.* Single upsets in the unprotected data pipelines can change a decision, a spike or a count without a flag: the readout synchronizers and filters, the tile and tower delay lines, the stretchers and condition stage, the periodic pulse counter, the link error counters, and the spike encoder and neuron datapaths. ``doc/upsets.rst`` lists each group with its effect, because triplicating the datapaths was not part of this design.
- *Blocking.* An upset of the rate memory wrapper's ``bypass_reg`` in the cycle after the memory read of an HM_STATUS access can make that one read return another readout's count, or the count from before the last visit. At a visit the record it feeds is caught by the readout index stored in the record's code.
- A deadtime count corrupted in all three copies keeps the trigger dead until its watchdog timeout plus 16 cycles, because the trigger holds an illegal state until its local reset.
- A time tag whose count and cycle field disagree (an upset in two copies) cannot be repaired by a local reset of COUNT, which resets repeatedly until safe mode. Only a global reset recovers it, because the time tag survives local resets.
- Local resets of COUNT that come more often than the PPS period keep the time tag from re-acquiring PPS while it flywheels, because each reset clears the spacing measurement.
- A stopped time base silences TRIGGER as well as COUNT, because the trigger's beat checks that the time base moves.
- The link receiver's hunt history is not triplicated, so an upset can delay a lock by one frame, with the tower unknown meanwhile.
- Single-bit errors corrected in the message queue, the rate memory, the in-flight queue and the two logs are not counted in any register. Two upsets in one queued message word before it is sent make that word undefined, and the message carries QUEUE_UNCORR.
- The ``busy_i`` and ``pps_i`` synchronizer copies are not refreshed from their vote, so upsets in two copies within two cycles pass. This is outside the single-upset bar.
- Two upsets in one shadow word within one scrub sweep (1,792 cycles when idle) are uncorrectable and lead to a safe load, and two upsets in one copy-pipeline triplet in one cycle can load a wrong active word that CFG_CRC, taken from the read-back, does not see. These are the residual limits of the shadow set and the copy.
- A byte slip of a locked link is recovered within 42 cycles of the first frame at the new alignment, because lock must first drop after four discarded frames. The 32-cycle relock bound holds from the first clean frame after the loss.

Verification
------------

- ``make test-long`` was started on this release but had not finished at the time of writing. The two-million-cycle upset run (with the upsets by name pattern into the hardened groups added) and the 1,250-event acceptance run have no figures on this release. ``tb_smoke_icarus`` passed in it, in 1,037 s.
- The unbounded trigger proofs run at a queue depth of 8, L from 12 to 20 and W from 1 to 5, and the bounded ones for 32 cycles at L = 20 and W = 1, which reach full occupancy (7 of 8 entries). The shipped depth of 128 and L above 20 are covered by simulation only (the trigger unit tests, ``tb_min_spacing``, ``formal_props_teamsim``) and by the checker assertions.
- The trigger proofs leave out upsets in the in-flight queue and changes of L or W while events are in flight, to keep the state space small.
- The watchdog proof holds the timeout constant through a run and leaves out a timeout of 0 (which acts as 1), to keep the proof unbounded.
- No 32-bit event or class counter wraps in simulation time, because that takes 2^32 events. Counter wrap is tested by near-wrap values written into all three copies in the ``counters`` unit test, and ``tb_counter_wrap`` wraps the 16-bit time base and the prescale counts.
- The mutant equivalence proofs run at the proof size. Rows whose text occurs more than once in their file (M05, M08, M10, M14) are found by their line number alone, so an edit above them must correct that number. The draw can pick a line inside a constant function, which makes a weak mutant.
- The top-level upset cases reach only triplet copies and memory arrays, because the testbench cannot deposit into plain flops under Verilator. The unprotected groups of ``doc/upsets.rst`` and the coded words of the message queue, a register array, are therefore not upset at the top level. The queue words are flipped in the ``evt_out_upset`` unit test.
- The long upset runs (``tb_upset_100k`` and ``tb_upset_2M``) check decisions, messages, counters, read-backs and PREADY, but not UPSET_COUNT, because the testbench does not count their upsets by unit group. The shorter ``tb_upset_*`` cases check every group's count.
- The coincidence unit, trigger, link group, counters, event output and input conditioner gather their triplet mismatches without a register, so ``tb_upset_mismatch`` flips the mismatch triplets of the configuration unit, health monitor, spike encoder, both neuron layers and fault manager only.
- ``neural`` with seed 3 (``make test-neural`` with ``+seed=3``, not in ``make test``) fails its spike drop-count check by one drop, which is thought to be the three-cycle lag of the count at the check but has not been shown.
- The HM_STATUS reads of the upset cases may wait up to 1,024 cycles, a bound the testbench chose because the specification gives none.
- The case generator leaves out a dead-run snapshot where it would meet another timed access or a local reset, where two edges are under 12 cycles apart, and in ``periodic_setup``, whose dead runs are relative to a commit.
- The model refuses a hit in the tick where a spike encoder reset's settle time ends and a window that closes during a trigger reset, because the specification leaves both open. It takes HM_WINDOW and the health thresholds from the cycle after the flush, and ``busy_i`` covers the mask updates after the safe load of ``tb_safe_mode`` for that reason.
- No top-level case raises CFG_ECC, WEIGHT_ECC or FLIGHT_ECC together with a watchdog fault, so the mixed order of the fault log is tested only in the ``fault_mgr`` unit test, which raises all sources in one cycle.
- The stuck-state hooks and ``force_cfg`` turn every assertion off for a few cycles around a deposit, because the triplet checkers see three copies change with no load.
- Messages placed relative to a commit are exact only without ``pps_i`` pulses and within the first second, because the model takes the time tag from ELAPSED there.
- Verilator places line points in procedural code only, so continuous assignments (``tk_top.v``, the SEC-DED coders, the CRC step) are outside the coverage figures.
- The hardening of this release (the triplicated APB slave and read path, copy and check pipelines, trigger stages, window registers, link state, health monitor and neural control, the voted busy and PPS synchronizers, the coded logs, rate words and message queue, the rebuilt tower delay and the upset counts) changes the architecture, and no review of it by reviewers outside the design has been held.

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

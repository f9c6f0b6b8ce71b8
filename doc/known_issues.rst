Known issues
============

Each entry names a test, target or feature that does not yet meet the
requirements, with the reason. Tests listed here stay in the suite, and
``dv/known_failures.txt`` names the failing ones so that ``make test`` reports
them apart.

Verification
------------

- The unbounded trigger proofs ``flight_code``, ``flight_fifo`` and
  ``decision_latency`` (the queue never full at any occupancy, and exactly one
  decision at t0 + L for any L and W) are not decided at the shipped queue
  depth of 128. The solver had not finished after about ten minutes of
  processor time per part. The same harness proves all three parts on copies
  of the trigger with the queue cut to 8 and to 32 entries, which checks the
  invariants but is not a proof of the product. The three proofs stay in
  ``make formal``, are stopped after 180 s and are listed in
  ``dv/known_failures.txt``.
- The trigger properties are proved at the shipped queue depth only by the
  bounded proofs. ``flight_fifo_bmc`` shows the queue never full for 120
  cycles from reset with L = 255 and W = 1, which fills at most about 60 of
  the 128 entries. ``decision_latency_bmc`` shows the decision timing for 100
  cycles from reset with L = 96 and W = 1, which covers only the first two
  decisions. Each takes three to five minutes on one core, so neither was
  taken deeper. Full occupancy, other values of L and W and later decisions are
  shown only by simulation (``trigger_latency`` reaches 127 entries and
  ``formal_props_teamsim`` 125) and by the checker assertions.
- ``make formal`` took 213 s and 292 s in two runs on 8 cores of a shared
  machine, and 696 s on 2 cores (``taskset -c 0,1``). The three undecided
  proofs use 540 s of processor time of this. On the 2 cores, which other work
  shared, ``flight_fifo_bmc`` took 457 s of its 900 s limit.
- The trigger proofs leave out upsets in the in-flight queue and changes of L
  or W while events are in flight.
- The watchdog proof holds the timeout constant through a run and leaves out a
  timeout of 0, which acts as 1.
- No 32-bit event or class counter can wrap in simulation time. Counter wrap
  is tested by writing near-wrap values into all three copies of a counter in
  the ``counters`` unit test, and the top-level ``tb_counter_wrap`` case wraps
  the 16-bit time base and prescale counts only.
- ``make ci`` took 35 minutes on 8 cores in a fresh clone, over the aim of
  ten minutes. Most of it is Verilator compiling the unit testbenches and the
  30 mutant copies.
- Line and branch coverage, the layout flow (``make pnr``), the equivalence
  check of routed netlists and the gate-level test are not run yet.
- The single-copy upset test has been run on the RTL only. The same test on a
  routed netlist, asked for by the second review, waits for the layout flow.
- The top-level smoke case under Icarus takes about 16 minutes (an 8-minute
  compile and under 20 cycles per second), so it runs under ``make test-long``
  and not in ``make test``.
- No top-level case cuts a message with a local reset of the event output, so
  the abort word and the resend are covered by the ``evt_out_reset`` unit test
  only.
- The ``msg_rel_commit`` and ``dead_rel_commit`` lines of the event file format
  are not implemented in the testbench, and no periodic-trigger case is
  checked at the top level, because the periodic phase starts at a flush cycle
  that the model cannot predict.

Design
------

- The shadow configuration set has no scrubber. A single-bit error is
  corrected on every read, but two upsets in one shadow word between host
  writes make it uncorrectable, which refuses the next commit and enters safe
  mode.
- The CRC accumulator used during a configuration copy, and the read-back
  register of the background sweep, are not triplicated. An upset there during
  a copy gives a false CRC fault, which leads to a safe load.
- The heartbeats of the health monitor and of the three neural units follow
  the time base from the counters unit rather than a counter of their own. A
  stuck time base would therefore stop them all, together with the trigger.
- A byte slip of a locked link is recovered within 42 cycles of the first
  frame at the new alignment, because lock must first drop after four
  discarded frames. The 32-cycle relock bound holds from the first clean frame
  after the loss.

Implementation
--------------

- Timing is met only before placement (``make synth``, +0.49 ns at 10.42 ns
  at the slow corner). Hold, placed wire delays and the fast corner wait for
  the layout flow, which has not been run.
- The input and output delays of the ports (3.10 ns, 30 percent of the cycle)
  are an assumed budget, because the integrating system has not given one.

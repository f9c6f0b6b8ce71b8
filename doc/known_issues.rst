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
- A full ``.ci/run`` has not been timed in a fresh clone since coverage, the
  proofs and the Icarus case joined ``make ci``, on 8 cores or on 2. The aim
  is half an hour on 8 cores and well under two hours on 2. See the README
  for the stage times measured so far.
- ``make mutants`` fails. The runner counted a mutant as killed whenever the
  text ``FAIL`` and the test name appeared in the log, and make echoes the
  build recipes of most unit tests, which hold that text. Judged by the
  verdict lines, 21 of the 30 rows are killed and 9 survive their tests: M02,
  M06, M08, M16, M21, M23, M24, M25 and M29. Each needs a new test, a proof of
  equivalence or a waiver.
- Verilator places line points in procedural code only. Continuous
  assignments, which carry much of the datapath (``tk_top.v``, the SEC-DED
  coders, the CRC step), are outside the line and branch figures.
- The layout flow (``make pnr``), the equivalence check of routed netlists
  and the gate-level test are not run yet.
- The single-copy upset test has been run on the RTL only. The same test on a
  routed netlist, asked for by the second review, waits for the layout flow.
- Only the smoke case runs at the top level under Icarus, and it is the
  longest test of ``make test``. On a loaded machine the compile took 18.5
  minutes and the case ran 7,091 cycles at 9 cycles per second. The proof-size
  build cannot stand in, because the model writes event files for the
  full-size block only.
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

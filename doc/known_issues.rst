Known issues
============

Each entry names a test, target or feature that does not yet meet the
requirements, with the reason. Tests listed here stay in the suite, and
``dv/known_failures.txt`` names the failing ones so that ``make test`` reports
them apart.

Verification
------------

- The formal proof ``flight_fifo`` is bounded at 120 cycles, which reaches
  about 60 events in flight, not the worst case of 127 near cycle 256. The
  queue's never-full rule at full occupancy is shown only by simulation
  (``trigger_latency`` reaches 127) and by the assertion in the trigger
  checker.
- The formal proof ``decision_latency`` is bounded at 100 cycles and fixes
  L = 96, W = 1, a zero summary and no neural data. Symbolic latency and
  window sizes did not finish in reasonable time.
- The watchdog proof uses timeouts of 4 to 8 cycles, below the specified
  minimum of 64, to stay small.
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

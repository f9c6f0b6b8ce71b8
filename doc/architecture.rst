Tiaki-TRG architecture
======================

Tiaki-TRG runs on one 96 MHz clock with one synchronous reset. Every
asynchronous input (readouts, PPS, busy) passes a two-flop synchronizer at the
edge of the block, so the inside is a single clock domain. Data moves forward
through a fixed pipeline that never stalls. A hit that enters at a given cycle
reaches every later stage at a cycle fixed by the configuration alone. Flow
control exists only at the APB slave (PREADY) and at the message stream
(TREADY), and output backpressure becomes deadtime, never a stall.

Units
-----

=====================  ====================  ===================================================
Unit                   Module                Job
=====================  ====================  ===================================================
Input conditioner      tk_input_cond         Synchronizers, glitch filter, holdoff, A/B merge
Link receivers         tk_link_rx (x16)      Frame alignment, CRC-8, sequence, lock, tower state
Health monitor         tk_health_mon         Rate counting, hot, dead and stuck, auto-mask, mask log
Alignment/coincidence  tk_coinc              Delays, stretchers, track and veto, trigger window
Spike encoder          tk_spike_enc          Tick binning, pending counts, overflow
Layer 1                tk_neuron_l1          16 tk_neuron_core of 8 neurons, weights in SEC-DED macros
Layer 2                tk_neuron_l2          16 output neurons, one macro each
Trigger engines        tk_trigger            In-flight queue, neural window, engines, classes, deadtime
Counters and time tag  tk_counters           Triplicated counters, time base, PPS time tag
Configuration          tk_cfg                APB slave, shadow RAM, commit engine, active set, CRC
Watchdog and faults    tk_fault_mgr          Heartbeats, local resets, fault log, safe mode
Event output           tk_evt_out            Message queue, CRC-32, AXI4-Stream master
=====================  ====================  ===================================================

Leaf wrappers hold everything that a library or a PDK could change:
``tk_sync_2ff``, ``tk_reset_sync``, ``tk_ram_sp``, ``tk_ram_1r1w``,
``tk_tmr_reg``, ``tk_secded_enc``, ``tk_secded_dec`` and ``tk_fifo``.

Unit interfaces
---------------

Each unit has ``clk``, ``rst_n`` (the synchronized global reset, active low) and,
if watched, ``local_rst_i`` from the watchdog (active high, 16 cycles) and
``heartbeat_o``. Units whose outputs must read unknown after a local reset also
get ``settle_i``, high during the local reset and the 128 cycles after it.
Cycle numbers below follow the timing convention of the interface
specification.

Conditioner to coincidence
~~~~~~~~~~~~~~~~~~~~~~~~~~

``tile_hit_o`` during cycle n is the registered tile hit h(n) of the
specification, and ``tile_unavail_o`` its registered unavailable flag, which is
also high while the conditioner is in local reset or settling. ``ro_pulse_o``
is p(n) and ``ro_level_o`` is s(n), both for the health monitor. ``ro_mask_i``
is the effective mask from the health monitor and is used as it arrives.

Link receiver to coincidence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receiver outputs are the tower state T(n) itself: ``tower_known_o``,
``tkr_x_o``, ``tkr_y_o``, ``cal_lo_o``, ``cal_hi_o`` and ``fe_flags_o`` change
at cycle F + 10 for frame F. ``frame_stb_o`` pulses in each cycle in which the
state is updated. While the group is in local reset or settling the tower is
unknown and its primitives are zero. The heartbeat pulses when the byte-slot
counter wraps, every 8 cycles, so all receivers beat in step.

Coincidence to trigger and spike encoder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``evt_valid_o`` pulses at the re-arm cycle t0 + W with ``evt_t0_o`` = t0 and
``evt_summary_o`` holding summary bits [10:0]. ``window_busy_o`` is high from
t0 to t0 + W inclusive. ``spike_in_o`` during cycle n holds the aligned spike
inputs of cycle n (hd(n) for tiles, and the delayed tower signals). Commit and
local-reset inhibits stop windows from opening. The window timer, t0 and the
partial summary are cleared only by the global reset, so a local reset of the
unit lets an open window close on time, with UNKNOWN_TOWER and UNKNOWN_VETO
set while the unit is in reset or settling.

Neural path
~~~~~~~~~~~

``spk_valid_o`` pulses at cycle 16k + 16 with ``spk_vec_o`` = S(k) and the
tick's overflow and held flags. ``drop_count_o`` is the number of hits dropped
in a cycle, added by the counters unit. Layer 1 computes tick k during tick
k + 1 and hands its spikes to layer 2 when done. Layer 2 starts at once and
``nn_valid_o`` pulses at exactly cycle 16k + 60 with the output spikes and four
flags of tick k. The trigger unit recovers k from the time base.

Trigger to counters and output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decision of an event is computed in cycle t0 + L - 1 and registered, so
``trigger_accept_o``, ``decide_stb_o``, ``decide_class_o``, ``eng_fired_o``,
``eng_passed_o``, ``presc_step_o`` and, for accepted events, ``acc_stb_o`` with
``acc_summary_o`` and ``acc_neural_o`` are all valid during cycle t0 + L. The
counters unit updates at the end of that cycle. ``presc_pass_i`` is the
combinational "prescale count is zero" of each engine, so a decision two cycles
later sees the updated counts. ``cycle_dead_o`` is registered and gives dead(n - 1)
during cycle n, so the counters' increments start at a flop. The counters unit
therefore counts LIVE and DEAD one cycle late, with a third late count of the
cycles counted. A snapshot takes the time tag in the snapshot cycle a and the
three late counts in cycle a + 1, when they hold ELAPSED, LIVE and DEAD of
cycle a. A register read comes no earlier than cycle a + 3, so the later load
is never seen.
``in_flight_o`` is high while any event has closed its window but has not been
decided. ``msg_room_i`` during cycle n tells whether the message queue has a
free slot in cycle n + 1, so that the trigger can register its decision.

Counters to everyone
~~~~~~~~~~~~~~~~~~~~

``timebase_o`` during cycle n is n modulo 2^16, taken from the voted ELAPSED
counter, so no local reset can shift it. ``time_tag_o``, ``flywheel_o`` and
``event_number_o`` are the voted values during the cycle. The event output unit
captures the event number and time tag during the accept cycle.

Configuration to everyone
~~~~~~~~~~~~~~~~~~~~~~~~~

Every ``cfg_*`` output is a voted field of the active set, already selected by
the active mode where the field is per mode. ``commit_inhibit_o`` covers steps 2
to 6 of the commit sequence. ``flush_o`` is high for the single flush cycle f.
``mask_apply_o`` pulses once in the copy step, and the health monitor loads its
staged mask into the active auto-mask at the end of that cycle. The drain step
starts two cycles after ``commit_inhibit_o`` rises and waits for
``window_busy_i`` and ``events_in_flight_i`` both low.

Register access
~~~~~~~~~~~~~~~

The APB slave, the register decode and the read multiplexer are in tk_cfg.
Status of other units arrives as plain wires. Memory-backed reads use a
request and acknowledge pair: ``rate_rd_req_o`` is held with its address until
``rate_rd_ack_i`` pulses with the data, and ``wt_req_o`` is held with
``wt_write_o``, ``wt_addr_o`` and ``wt_wdata_o`` until the addressed layer pulses
its ``wt_ack_o``, with ``wt_err_o`` for a refused access. Pops of the fault and
mask logs are one-cycle pulses.

Watchdog
~~~~~~~~

``unit_rst_o[u]`` is high for 16 cycles, and ``unit_settle_o[u]`` covers those
cycles and the 128 that follow. ``front_inhibit_o`` is the OR of the settle
signals of the conditioner, link group, coincidence and trigger units.

Pipeline and latency budget
---------------------------

The decision latency L (96 to 255 cycles, 192 after reset) is counted from the
window opening cycle t0 to the accept strobe. The front end before t0 is fixed
by the configuration alone: two synchronizer flops, the glitch filter width,
the A/B merge register, the channel delay, the stretcher register and the
condition register. The interface specification gives the resulting delay
from a port to t0.

The neural path works in 16-cycle ticks. The spike vector of tick k is handed
to layer 1 at cycle 16k + 16. Layer 1 reads its 64 rows in 16 cycles and hands
its spikes over at 16k + 38. Layer 2 reads its 16 rows and presents the output
of tick k at exactly 16k + 60. The latest tick that overlaps an event's window
ends at t0 + W - 1 with W at most 32, so its output is there by t0 + 91. The
decision pipeline takes four cycles, and the accept strobe at t0 + 96 is the
earliest that the shortest latency allows.

Memories
--------

==========================  ========  ===================================  ==============================
Memory                      Count     Shape                                Implementation
==========================  ========  ===================================  ==============================
Layer-1 weights             64        64 x 64, 16 rows used                IHP single-port macro
Layer-2 weights             16        64 x 64, 16 rows used                IHP single-port macro
Shadow configuration        1         512 x 64, 448 words of 39 bits used  IHP single-port macro
Health rate counts          3         256 x 32, 192 words used             IHP two-port macro
In-flight events            1         128 x 26 with SEC-DED                Flops behind tk_fifo
Message queue               1         4 messages                           Flops
Fault and mask logs         2         32 entries each                      Flops behind tk_fifo
==========================  ========  ===================================  ==============================

Every weight memory sets the wrapper's macro parameter, because each holds
exactly 4,096 bits and would otherwise fall under the flop limit. The unused
48 rows of each weight macro are kept for a second weight bank. A macro output
is registered before any logic, since its clock-to-output time is about half
the cycle at the slow corner. The rate memory holds the three coded words of a
readout in one 95-bit word, which fills three 32-bit macros side by side.

Hardening
---------

The active configuration, every counter and the time tag, the control state
of the trigger, commit engine, watchdog and time tag, the prescale counts, the
auto-mask and the pointers of the in-flight queue and the logs are held in
tk_tmr_reg triplets. Each copy reloads the vote every cycle, so a single upset
is gone after one edge and never reaches a decision. The weights, the shadow
set and the in-flight entries are SEC-DED protected. Data pipeline registers
are not hardened, because they flush within the decision latency. The tile and
tower delays are shift lines with no pointer. A tower delay selects its tap
with the delay word of the present cycle, and takes the cycles since the last
clear from a register that reloads every cycle from a triplicated count, so an
upset in any of its flops changes the delayed state of one tower for one cycle
and never shifts its alignment. The three
copies carry keep attributes, and a synthesis test checks that they survive as
three flops per bit.

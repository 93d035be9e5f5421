bceq top-level test plan
========================

We verify ``bceq_top`` from its interface specification alone. Every test is
a case directory that ``dv/bceq/scripts/mk_case.py`` writes from a named
scenario and the channel options. The script runs the bit-accurate model
(``model/bceq_model.py``) segment by segment, carrying the taps, and a
register model of the slice (``model/bceq_cases.py``) that applies commits,
swaps, tap loads, snapshots and resets in the order the testbench makes them
happen. The testbench only drives the case and compares. Every output beat
and every snapshot word is checked bit for bit against the model, and the
SNR targets are judged on the received windows against the float64 model
(``model/bceq_float.py``) with the SNR measure of the model study.

Testbench
---------

The testbench is plain SystemVerilog with tasks, in ``dv/bceq/tb``. It reads
the case directory named by ``+case=DIR`` and runs ``scenario.txt`` line by
line. The random gaps and stalls come from generators of the bus models,
seeded by ``+tb_seed``, so a test gives the same traffic in every simulator.
The sink and the APB master are shared with the CPR testbench in
``dv/shared/tb``. This testbench sets the sink's ``OWN_RANDOM`` and clears
its ``PLUSARG_SETTINGS``, and it leaves ``pprot`` of the master unconnected.

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Role
   * - source
     - ``bceq_tb_axis_source.sv``
     - sends the beats of ``input.hex`` segment by segment, SOS on the first
       beat, whole or cut after N beats, orphan beats of random data, random
       gaps, random TUSER and data while idle
   * - sink
     - ``dv/shared/tb/tb_axis_sink.sv``
     - drives ``m_axis_tready`` with random stalls, optional stalls of 600 to
       4,000 cycles, and a hold from the scenario
   * - APB master
     - ``dv/shared/tb/tb_apb_master.sv``
     - setup and access phases driven at the falling edge, waits for PREADY,
       returns PRDATA and PSLVERR and records the setup cycle
   * - scoreboard
     - ``bceq_tb_scoreboard.sv``
     - compares every output beat with ``expected.hex`` window by window,
       checks TLAST on the last beat of each window, keeps the tap words of
       every window and writes ``received.hex``
   * - top checker
     - ``dv/bceq/bind/bceq_top_checker.sv``
     - assertions and cover points on the ports, bound to ``bceq_top``
   * - unit checkers
     - ``dv/bceq/bind/bind.f``
     - every unit checker of the designers, bound to its unit in each
       top-level test
   * - runner
     - ``tb_top.sv``
     - scenario commands, reset, snapshot checks, watchdog, target
       measurements and the closing ``N passed, N failed`` line

The testbench drives inputs after the rising edge and samples completions at
the falling edge. A reset flushes the source and drops from the scoreboard
every window that has not fully left ``m_axis``. A command after ``reset``
runs in the first cycle after reset, so an APB setup phase and a start beat
can meet that cycle.

Start state
~~~~~~~~~~~

In the simulator the units under test run in two states, and every
register and memory word in them starts from a value drawn from the seed of
the run. The testbench around them stays four-state. The macro builds start
from X, because only a four-state run carries the X that the macro models
drive on a stale read to the checks. The top-level tests whose checks column
names ``x_start`` (smoke and reset_mid at both LANES) also start from X,
because the checkers are bound inside the units and their checks for unknown
bits can fail only in a four-state run.

.. list-table::
   :header-rows: 1

   * - Run
     - Starts from
   * - top-level tests
     - random values in ``bceq_top``, drawn from the test's seed
   * - top-level tests marked ``x_start``
     - X
   * - framing unit testbench, flip-flop build
     - random values in ``bceq_in`` and ``bceq_out``
   * - framing unit testbench, macro build
     - X
   * - register unit testbench
     - random values in ``bceq_regs``
   * - FFT and CD chain unit testbench, flip-flop build
     - random values in ``bceq_fft``, ``bceq_cd`` and ``bceq_ifft``
   * - FFT and CD chain unit testbench, macro build
     - X
   * - equalizer unit testbench
     - random values in ``bceq_mimo`` and ``bceq_adapt``
   * - every run under Verilator (``make coverage BLOCK=bceq``)
     - zero in every variable, the testbench's included

The coverage runs start at zero because a random start under Verilator
counts the output saturation of ``bceq_ifft``, the clamp of the error power
and the saturation of ``bcpr_fft_round.v`` as reached on the contents of
datapath registers that no data has written yet.

Case directory
--------------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``scenario.txt``
     - the commands below, with every expected register value and PSLVERR
   * - ``input.hex``
     - 1,024 / LANES input beats per segment index, in index order; a cut
       segment keeps its whole segment here and the scenario sends fewer
       beats
   * - ``windows.txt``
     - one line per sent segment in send order: reset epoch, sequence
       number, segment index and W
   * - ``expected.hex``
     - the output beats of each window of ``windows.txt``, in order
   * - ``taps.hex``
     - the 88 tap words after each window, the state carried to the next
       segment
   * - ``epow.txt``
     - EPOW and event bits of each window, for reading a failure
   * - ``cover.json``
     - the datapath cover points that the model counted on each window
   * - ``completed.txt``
     - written by the testbench, the windows that left ``m_axis`` whole
   * - ``measure.json``, ``transmitted.npz``
     - sent symbols, laser phase and reference powers for the SNR checks
   * - ``received.hex``
     - written by the testbench, one output beat a line

Python follows the order of admissions through the scenario's waits. An
access that changes or reads what an admission changes is made only after a
wait that fixes which admissions have happened (``wait_sent``,
``wait_accept``, ``wait_done``) and with enough beats left in the open
segment to complete first. ``mk_case.py`` refuses a scenario that breaks this
rule. Where a result depends on timing that the specification leaves open,
the model marks it unknown and the testbench does not compare it (STATUS
SHADOW_BUSY during traffic, a snapshot taken during traffic).

Scenario commands
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - ``apb_write A D E S``
     - writes D at A with strobes S, expects PSLVERR E
   * - ``apb_read A D M E``
     - reads A, expects PSLVERR E and, without an error, D under mask M
   * - ``apb_poll A M V N``
     - reads A until it equals V under mask M, at most N reads
   * - ``send I N``
     - queues segment I, its first N beats
   * - ``orphan N``
     - queues N beats without SOS
   * - ``wait_sent I N``
     - waits until N beats of segment I were taken; a segment already past
       N beats fails, because the scenario times its accesses from here
   * - ``wait_accept I``
     - returns at the edge that takes the start beat of I, so the next
       access has its setup phase in the admission cycle
   * - ``wait_done``
     - waits until the source is idle and every window has left, then 24
       cycles more, the time ERROR_POWER may take after a window's last beat
   * - ``cycles N``
     - waits N cycles
   * - ``reset N``
     - holds ``rst_n`` low for N cycles and flushes the source
   * - ``apb_reset W A D K N``
     - starts an access and holds ``rst_n`` low for N cycles from the edge
       that ends its first K cycles; the scenario then reads that the
       access had no effect
   * - ``check_ready_low N``
     - ``s_axis_tready`` was low at the first N edges after the release
   * - ``check_accept I K``
     - the start beat of I was taken at edge K after the release
   * - ``check_events E M``
     - reads EVENTS, expects E under mask M, then clears every bit
   * - ``irq_check L``
     - ``irq`` equals L two edges later
   * - ``traffic G S L``
     - input gap percentage, sink stall percentage, long stalls on or off
   * - ``sink_hold 1``, ``sink_hold 0``
     - holds ``m_axis_tready`` low, and releases it
   * - ``wait_credit_stall N``
     - waits until a first beat has waited on ``s_axis_tready`` for 16
       cycles between segments and checks that the output FIFO had no room
       for the longer of the next and the staged window
   * - ``snapshot_mark``
     - records the setup cycle of the SNAPSHOT request just written
   * - ``snapshot_check I P``
     - waits for SNAPSHOT_VALID, reads SNAPSHOT_SEGMENT and the 88 words,
       one every P cycles, and compares them with the taps of that window
       (segment I when I is not negative)
   * - ``snapshot_sweep F L``
     - finds by bisection the request offset after an admission at which
       the snapshot moves to the next window end, on segments up to L

A snapshot taken during traffic is checked against the request. Its window
must not have left ``m_axis`` before the request, and the segment before it
must have been admitted before the request. Together these place it at the
first window end after the request.

Plusargs
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Effect
   * - ``+case=DIR``, ``+name=N``
     - none
     - case directory and the name in the summary line
   * - ``+tb_seed=N``
     - 1
     - seed of the gaps and stalls
   * - ``+gap_pct=N``, ``+stall_pct=N``, ``+stall_long=1``
     - 0
     - initial traffic, which ``traffic`` can change
   * - ``+check_latency=1``
     - 0
     - prints the latency of every full segment and, at LANES 4, fails one
       above 640 cycles
   * - ``+check_throughput=1``
     - 0
     - fails back-to-back admissions not exactly 1,024 / LANES cycles apart
   * - ``+timeout_cycles=N``
     - 3,000,000
     - watchdog, a failure

Checks
------

- Every output beat of every window equals ``expected.hex``, in order, and
  TLAST is set exactly on the last beat of each window. A beat with no
  window outstanding fails.
- Every APB access completes with the expected PSLVERR and read data.
- Every snapshot read gives the 88 tap words of the model after the window
  that SNAPSHOT_SEGMENT names.
- The top checker asserts:

  - AXI4-Stream hold on both streams, known outputs and no unknown output
    bits while TVALID is high;
  - ``s_axis_tready``, ``m_axis_tvalid`` and ``s_apb_pready`` low from the
    second reset cycle through the first cycle after reset, and
    ``s_axis_tready`` high in the second cycle after reset;
  - ``s_axis_tready`` high while a segment is open, and low from the cycle
    after a cut through the last padding beat;
  - each admission yields exactly W symbols with TLAST on the W / LANES-th
    beat, W tracked from the WINDOW and COMMIT writes at the ports, and at
    most 4,096 symbol times reserved between admission and output;
  - APB setup and hold, no wait states outside the CD table, at most 4 in
    it, zero read data with PSLVERR, PSLVERR for holes, misaligned
    addresses, partial strobes, read-only registers, SNAPSHOT writes and
    RING_COUNT above 16, none for accesses that are never refused, and the
    ID value;
  - ``irq`` equal to EVENTS AND IRQ_EN as an EVENTS read returns it, and low
    while IRQ_EN is clear.

- The unit checkers run in every test.
- ``dv/bceq/scripts/measure.py`` judges the SNR targets on ``received.hex``.

Targets
-------

The measure removes the known laser phase, matches each output to the sent
polarization it correlates with best and fits one complex gain per output
and segment. The channel is 3,400 ps/nm with the matched filter folded into
the CD table (G 128), 1 ps DGD, 1 dB PDL, 100 kHz linewidth, W 888 from s 68,
slice 0 of 36, CMA with STEP_CMA 8 for the first 8 segments and RDE with
STEP_RDE 4 from a commit between segments 8 and 9.

.. list-table::
   :header-rows: 1

   * - Target (LANES 4)
     - Test
     - Judged by
   * - one admission every 256 cycles
     - back_to_back, back_to_back_max
     - every interval between back-to-back admissions, sink ready
   * - latency at most 640 cycles
     - latency_sweep, and every test with ``+check_latency=1``
     - last input beat to first output beat of every full segment
   * - within 0.2 dB of the float64 model
     - snr_12, snr_16, snr_22
     - steady SNR over segments 25 to 40, channel seed 1
   * - within 0.5 dB of steady state by segment 24
     - convergence (start crosstalk 0.1, 16 dB on channel seed 5 and
       22 dB on seed 6), convergence_random (Haar-random Jones matrix,
       channel seed 1)
     - every segment from 24 on within 0.5 dB of the SNR over segments
       31 to 40
   * - at most 0.5 dB loss at 50 krad/s
     - tracking_12, tracking_16, tracking_22
     - steady SNR over segments 25 to 64 against the bit-accurate model on
       the same channel with a fixed rotation, channel seed 1

A comparison needs a converged reference. The float64 model in the SNR
tests and the fixed-rotation run in the tracking tests must come within
6 dB of the input SNR, the floor of the model study, or the test fails.

The loop's figures depend on the channel. With channel seeds 3 and 7 instead
of the listed ones, convergence at 16 dB settles on a state 3 to 4 dB short
(from segment 31 and 34), and tracking_16 with seed 7 loses 4.6 dB, while
the design stays bit-exact with the model. The passing targets therefore
hold on the stated channels only.

Tests
-----

The list is ``dv/bceq/tests/tests.txt``. ``make test BLOCK=bceq`` runs the
unit tests and the whole list, and ``make test BLOCK=bceq TEST=irq SEED=7``
runs one test at every LANES it is listed for. Each test runs in a
simulation of its own.

.. list-table::
   :header-rows: 1

   * - Test
     - LANES
     - Checks
   * - smoke
     - 4, 1
     - three segments, a snapshot, counters, events
   * - back_to_back
     - 4, 1
     - 24 (12) segments back to back at W 888, admission interval, latency
   * - back_to_back_max
     - 4, 1
     - the same at the longest possible window, s 3 and W 1,016 (1,019) with
       G 0, four windows in the FIFO at once
   * - latency_sweep
     - 4, 1
     - window starts from 67 to 1,018, the last one illegal; latency of each
   * - convergence, convergence_random
     - 4
     - 40 segments from the reset taps, bit for bit, settling segment
   * - tracking_12, tracking_16, tracking_22
     - 4
     - 64 segments at 50 krad/s, bit for bit, loss against a fixed rotation
   * - snr_12, snr_16, snr_22
     - 4 (snr_16 also at 1)
     - 40 segments, bit for bit, steady SNR against the float64 model
   * - gaps_same
     - 4, 1
     - the same segments without, then after a reset with, 30 % input gaps
       and sink stalls; the model gives both halves the same windows and
       snapshot
   * - load_in_flight
     - 4, 1
     - a LOAD request and a commit with SWAP into a bank with other rings
       while segment 7 is sent and 4 to 6 are in flight; both apply at
       segment 8, LOAD_SEGMENT, bit for bit
   * - staged_write_pending
     - 4, 1
     - a pending load refuses STAGED writes, a second LOAD and LOAD with
       SNAPSHOT, changes nothing, and the load is made with the first set
   * - snapshot_slow
     - 4, 1
     - a snapshot during traffic read one word every 40 (100) cycles across
       many window ends, then the sweep to the window-end cycle
   * - after_adapting
     - 4, 1
     - an illegal, a cut, an all-zero, a frozen and an equalizer-off segment
       right after adapting ones, snapshots during traffic and after
   * - full_scale
     - 4, 1
     - constant -128, random and alternating full-scale segments with the CD
       stage applied and bypassed, step 0 to saturate the taps
   * - sink_stalls
     - 4, 1
     - 40 % sink stalls with long stalls, then a held sink until admission
       stops for lack of credit
   * - reset_mid
     - 4, 1
     - reset in the middle of a segment under gaps and stalls, an APB read
       and a start beat in the first cycle after reset, the segment run with
       BANK_VALID clear, a reset met by an APB write, then traffic again
   * - bank_swap_mid
     - 4, 1
     - a swap requested mid-segment, SHADOW_BUSY refusals after it, a commit
       and a LOAD in the cycle of an admission
   * - apb_errors
     - 4, 1
     - holes, misaligned addresses, strobes, read-only registers, zero reads
       of COMMIT and TAP_CTRL, field masks, tap sign extension, impossible
       windows, pending commit, shadow bank under SWAP_PENDING and
       SHADOW_BUSY, pending load and snapshot (LOAD with SNAPSHOT refused
       when either is pending), SNAPSHOT read while not valid
   * - frame_errors
     - 4, 1
     - orphans, segments cut after half, one and all but one beat, an orphan
       waiting without credit, counters and events
   * - irq
     - 4, 1
     - IRQ_EN, W1C, ERROR_POWER_HIGH with a threshold between the error
       powers of the segments, SNAPSHOT_DONE
   * - cd_table
     - 4, 1
     - CD table written and read back in full, used, a second bank at half
       the dispersion, then the stage bypassed

Cover points
------------

Each cover point is counted in every run, and the runner prints the points
that no passing test reached. The datapath points are counted by
``mk_case.py`` per window, and the runner adds up only the windows that left
``m_axis`` whole, which the design matched bit for bit.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Rule
     - Reached by
   * - ``commit_at_admission``
     - a commit in the cycle of an admission applies at the following one
     - bank_swap_mid
   * - ``load_at_admission``
     - a LOAD in the cycle of an admission is carried by the following one
     - bank_swap_mid
   * - ``snapshot_at_window_end``
     - a SNAPSHOT request in the cycle of a window end takes the next one
     - snapshot_slow
   * - ``cut_segment``, ``orphan``
     - cut segments and orphan beats
     - frame_errors, after_adapting
   * - ``orphan_no_credit``, ``credit_limit``, ``credit_stall_checked``
     - an orphan and a start beat wait while the FIFO has no room
     - frame_errors, sink_stalls
   * - ``shadow_refused``
     - a shadow-bank access under SWAP_PENDING or SHADOW_BUSY
     - apb_errors, bank_swap_mid
   * - ``shadow_free``
     - SHADOW_BUSY clearing as ERROR_POWER takes the last shadow segment
     - apb_errors, bank_swap_mid, load_in_flight
   * - ``seg_in_with_commit``
     - SEG_IN counting an admission that applied a commit
     - every test
   * - ``orphan_counted``
     - ORPHANS counting an orphan the cycle after FRAME_ORPHAN
     - frame_errors, irq
   * - ``event_*``
     - each EVENTS bit read back set
     - frame_errors, after_adapting, full_scale, irq, smoke, load_in_flight,
       reset_mid
   * - ``ring_0`` to ``ring_8``, ``ring_fallback``
     - each ring of the designed table decided, and the last ring taken
       when no threshold is above the power
     - the RDE tests, load_in_flight
   * - ``tap_saturated``, ``error_saturated``, ``output_saturated``
     - saturation of the tap update, e and y
     - full_scale, load_in_flight and the slice tests
   * - ``tlast_stalled``
     - TLAST held under a stalled sink
     - sink_stalls
   * - ``apb_first_cycle``, ``sos_first_cycle``, ``reset_under_traffic``
     - an access and a start beat in the first cycle after reset
     - reset_mid
   * - ``cd_wait_state``, ``partial_strobe_refused``, ``irq_rise``,
       ``irq_fall``, ``back_to_back_start``, ``input_gap_mid_segment``
     - wait states, strobes, the interrupt, back-to-back and gapped input
     - cd_table, apb_errors, irq, back_to_back, frame_errors

Not checked at the ports
------------------------

An EVENTS clear in the same cycle as the event it clears is not checked.
The cycle in which an event happens inside the slice is not visible at the
ports, so a clear that loses a same-cycle event looks like an event one
cycle earlier. The register unit test covers it.

Known issues
------------

``dv/bceq/tests/known_issues.txt`` lists the tests that fail with the
reason. The runner reports them as KNOWN and they do not fail the run. Three
are findings of the algorithm, shown by the model as well as the design:
convergence_random (no separation from a random polarization state),
tracking_12 and snr_12 (the loop loses lock at 12 dB).

Coverage
--------

``make coverage BLOCK=bceq`` measures line and branch coverage of
``rtl/bceq`` and of the ``rtl/shared`` modules that the slice instantiates,
under Verilator, and reads the cover points above from the same run. The
whole top-level list runs on ``bceq_top``, the LANES 1 tests at LANES 1 and
the LANES 4 tests at LANES 4, each part on its own build. The DSP chain unit
testbench at LANES 1 and 4 and the equalizer unit testbench run under
Verilator as well. The DSP chain runs on the flop build only, because the
macro build would add about five minutes and differs only in the RAM models.
The register and framing unit testbenches fail under Verilator 5.052, so they
run in the simulator only. The whole run took 308 s on four cores.

A line counts as covered when any instance of either build reached it. The
branches are both arms of every ``if`` and every ``case`` item. The run fails
under 90 percent of lines or of branches, when a cover point of the table
above is missed, and when a test fails that is not a known issue. The data of
a failing test, a known issue included, is not merged. The cover properties
of the checker and the testbench are read from the coverage data. The EVENTS
bits are taken from the testbench's own counts instead, because Verilator
gives the cover property in its generate loop a single point for all eight
bits. The datapath points are summed as the runner sums them. The unreached
lines and branches are written to ``build/bceq_coverage/missed.txt``.

.. list-table::
   :header-rows: 1

   * - Measure
     - Reached
     - Target
   * - lines
     - 1,060 of 1,104 (96.0 %)
     - 90 %
   * - branches
     - 508 of 525 (96.8 %)
     - 90 %
   * - cover points
     - 40 of 40
     - all

Verilator counts the lines of constant functions, which run only at
elaboration. These are the macro selection of ``bcpr_ram_sp.v`` and the level
count of ``bceq_mimo_csa.v``. They account for all 44 unreached lines and
for 14 of the 17 unreached branches. The other three branches are not reached
by any test:

- the clamp of the error power to its register width
  (``bceq_adapt_power.v``, ``g_clamp``),
- the clamp of the span's first beat to beat 0 in ``bceq_ifft.v``, which only
  an impossible window start can take,
- the saturation of an out-of-range result in ``bcpr_fft_round.v``.

The IFFT output saturation in ``bceq_ifft.v`` is reached only by the DSP
chain unit testbench.

This file is excluded, in ``dv/bceq/verilator/coverage.vlt`` with its reason:

.. list-table::
   :header-rows: 1

   * - File
     - Reason
   * - ``bcpr_twiddle_rom.v``
     - generated constant table, one ``case`` item per entry. Which entries
       a test reads depends on the FFT size and the data, and
       ``tb_twiddle_rom`` checks all 2,048 entries.

Formal proofs
-------------

``make formal BLOCK=bceq`` runs every task in ``formal/bceq/formal.mk`` with
SymbiYosys, and ``make formal`` runs them with those of the CPR slice. Any
result other than PASS fails the run. Every proof task below is unbounded:
the k-induction tasks close at the depth given in their ``.sby`` file, and
the PDR tasks need none. The cover
tasks show that the harnesses reach full FIFOs, stalled sinks, held start
beats, bank swaps, refused commits, carried loads and landed updates. The
whole set takes under 2 minutes with four jobs. The longest tasks take 1 to
1.5 minutes on one core (``out.watch``, and ``out.drain``, whose PDR run has
varied from 25 s to 2 minutes).

Reduced sizes are set through ``formal/bceq/bceq_defines_small.vh``:
``SMALL_OUT_SYMBOLS`` cuts the output FIFO, ``SMALL_SAMPLE_W`` the output
samples and ``SMALL_NFFT`` the segment. The FIFO control and the framing do
not depend on these sizes, so we prove order and framing small and the
credits at full size.

Harnesses
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Harness in ``formal/bceq/``
     - Units
     - Environment
   * - ``bceq_out_formal.sv``
     - ``bceq_out``, ``bcpr_fifo_pr``, ``bcpr_skid``
     - Admissions charge 1 to the FIFO depth in beats and never more than the
       credits. Beats come only for charged windows, with any gaps, and TLAST
       is free. The sink is free. One watched beat, anywhere in the stream,
       carries bit 0 of its data set, and every other beat carries it clear.
   * - ``bceq_in_formal.sv``
     - ``bceq_in``
     - Free source (valid, SOS and data), resets at any time, a pool of 31
       credits returned at any pace. The admitted window is no longer than the
       one checked two cycles earlier, which ``regs.prove`` proves.
   * - ``bceq_regs_formal.sv``
     - ``bceq_regs`` admitting through ``bceq_in``
     - APB4 master free within the protocol, free source, resets at any time,
       a credit pool of the full FIFO. The equalizer finishes segments in
       order, with at most four between admission and the equalizer, and
       makes a load only while its segment is in flight.
   * - ``bceq_adapt_formal.sv``
     - ``bceq_adapt``, full size
     - ``bcpr_cmul3`` is replaced by ``bcpr_cmul3_cut.v``, whose products are
       free, so every update takes any value. The filter output is free.

In the watched-beat tasks every storage place of the FIFO and the skid
buffer (skid registers, head queue, RAM read data, RAM rows, half register,
write register) is given its place in the leaving order. These invariants are
asserted along with the properties, so that the induction closes at depth 2.
A fault in the FIFO therefore often fails one of them first.

Tasks
~~~~~

.. list-table::
   :header-rows: 1

   * - Task
     - Size, engine
     - What is proved
     - Planted fault, failing assertion
   * - ``out.credit``, ``out.credit4``
     - full FIFO (4,096 beats at LANES 1, 1,024 at LANES 4), k-induction,
       depth 4
     - Credits never exceed the FIFO depth and never go negative, the FIFO
       never overflows, and credits, owed beats, the write register, the FIFO
       and the skid buffer add up to the depth, under any sink behaviour.
     - Credit returned on ``m_axis_tvalid`` instead of a transfer:
       ``a_credit_sum``
   * - ``out.watch``
     - LANES 1, 16-beat FIFO, 20-bit samples, k-induction, depth 2
     - The watched beat leaves exactly once, after exactly the beats written
       before it, with its data and its TLAST. No beat leaves that was not
       written. ``seg_out`` follows each last beat by one cycle.
     - Skid buffer loading the input over a held beat: ``a_skid_places``.
       Halves of a FIFO row swapped on read: ``a_head_places``. TLAST taken
       from the FIFO head: ``a_watch_last``
   * - ``out.watch4``
     - LANES 4, 16-beat FIFO, 2-bit samples, k-induction, depth 2
     - as ``out.watch``
     - Skid buffer fault as above: ``a_skid_places``
   * - ``out.drain``
     - LANES 1, 8-beat FIFO, 1-bit samples, PDR
     - With the sink ready and no new beat for the FIFO depth plus 6 cycles,
       every beat has left.
     - Lone even entry fetched only with two unfetched: ``a_drain_bound``
   * - ``in.prove``, ``in.prove4``
     - 4-beat segments (LANES 1 and 4), PDR
     - ``s_axis_tready`` is low in every reset cycle after the first and in
       the first cycle after reset. Every start beat taken is admitted once,
       and at most one waits. Every admitted segment gives exactly
       NFFT / (2 LANES) beats to ``fft_in`` (1,024 / LANES at full size),
       padding included, the next segment starting only after the last beat. Credits never go negative.
     - Last beat one early: ``a_last_place``. Ready set by reset:
       ``a_reset_ready``. Held start beat dropped: ``a_starts_bound``,
       ``a_admit_owed``
   * - ``in.release``, ``in.release4``
     - 4-beat segments (LANES 1 and 4), credits always free, PDR
     - A taken start beat is admitted within the segment length plus 3
       cycles, so a cut segment's held beat is never lost.
     - Credit check with ``>`` for ``>=``: ``a_release``
   * - ``regs.prove``, ``regs.prove4``
     - 4-beat segments (LANES 1 and 4), full credit pool, k-induction,
       depth 8
     - The active bank, BANK_VALID and the committed modes change only at an
       admission, which applies the pending set and the swap. A commit while
       one is pending ends with PSLVERR and leaves the pending set alone. The
       per-bank counts behind SHADOW_BUSY equal the segments of each bank in
       flight, so they never underflow. Every accepted LOAD request is
       carried by exactly the next admission. The admitted window is never
       longer than the one the credits were checked for, so credits never go
       negative.
     - Pending commit not refused: ``a_refused``. Bank 1 finish decoded as
       bank 0: ``a_bank1_busy``. LOAD in an admission's cycle lost:
       ``a_load_carry``. Credit check without the staged window:
       ``a_len_checked``. Commit writing the committed modes:
       ``a_ctrl_held``
   * - ``adapt.update``, ``adapt.update4``
     - full size, products cut, k-induction, depth 20
     - The taps are updated for exactly the beats b of adapting segments with
       b + D <= W / LANES - 1, each 16 cycles after its ``err`` beat.
     - Last kept beat one late: ``a_update_beat``. FREEZE ignored:
       ``a_update_beat``. Input pad one cycle short: ``a_index``
   * - ``adapt.held``, ``adapt.held4``
     - full size, products cut, k-induction, depth 2
     - The tap state changes only by an update or a tap load.
     - State written on a rounding bit without an update:
       ``a_state_held``

Each fault was applied to a copy of the RTL outside the repository. Where the
task is a k-induction with a short base case, the copy was run as a bounded
check (depth 12 for the credits, 20 otherwise) so that the fault shows as a
trace from reset rather than as a failed induction step. Every fault gave
such a trace.

Together, ``adapt.update`` and ``adapt.held`` give the rule of "bceq
interface specification", section "Adaptation", that a segment that does not
adapt leaves the taps unchanged. Its beats update nothing, and the last update of the previous
window lands 16 cycles after its beat, before that window's last beat. The
loop delay also needs the filter's 6 cycles from taking the taps to the
``err`` beat, which are not proved: with them an update lands D - 1 edges
after its beat took its taps, so beat b + D is the first to use it.

Limits
~~~~~~

- The watched-beat and drain proofs use a FIFO of 16 or 8 beats. Only the
  credit proofs run at full size.
- ``regs.prove`` assumes at most four segments between admission and the
  equalizer, which admission 600 to 830 cycles ahead of the equalizer
  ("Design review", row 2) allows. More are not covered.
- Admission to the output FIFO is proved in two halves, ``regs.prove`` up to
  the credit charge and ``out.credit`` from it. The datapath between them is
  not in either proof.

Bound checkers
~~~~~~~~~~~~~~

The properties of ``out``, ``in`` and ``regs`` are also written as concurrent
assertions for simulation, in a section headed PROVED PROPERTIES at the end of
``dv/bceq/bind/bceq_out_checker.sv`` (``bceq_out_order_checker``),
``dv/bceq/bind/bceq_in_checker.sv`` (``bceq_in_start_checker``) and
``dv/bceq/bind/bceq_regs_checker.sv`` (``bceq_regs_commit_checker``). Each
section holds its own checker module and bind. The properties of ``adapt``
were already there as ``a_landing``, ``a_landing_source`` and
``a_state_writes`` of ``dv/bceq/bind/bceq_adapt_checker.sv``. The ``ctrl``
unit benches and the top-level tests smoke, sink_stalls, frame_errors,
load_in_flight, reset_mid, bank_swap_mid and apb_errors pass with the new
sections. With the skid buffer fault ``a_order`` fires in the framing bench,
and with the lost LOAD ``a_load_once`` fires in the register bench.

``dv/bceq/bind/bceq_regs_timing_checker.sv`` holds the register timing of
the specification in every top-level test: SEG_IN counting in the second
cycle after an admission, ORPHANS in the cycle after FRAME_ORPHAN, and
SHADOW_BUSY clearing in the cycle in which ERROR_POWER takes the last
shadow-bank segment. Each assertion fired on a one-cycle shift planted in a
scratch copy (smoke, frame_errors and bank_swap_mid).

Mutants
-------

``dv/bceq/mutants/mutants.tsv`` holds 30 one-line faults, deliberate test
bugs each applied to a copy of the tree, drawn once with ``shuf`` across the
eight units (15 in control logic) by::

   python3 dv/shared/mutants/draw.py --block bceq --unit in=4=unit:frame=rtl/bceq/bceq_in.v=2 ...

with 4 rows for bceq_in, 3 each for bceq_fft, bceq_cd, bceq_ifft and
bceq_out, 4 for bceq_mimo, 6 for bceq_adapt and 4 for bceq_regs, and
committed before any run. ``make mutants BLOCK=bceq`` runs them through
``dv/shared/mutants/run.py`` against the unit testbench each row names, with
the rules of the CPR slice (test plan of the CPR slice, section "Mutants").
The first run left nine survivors:

- Row 18 (the valid pipe of the adaptation loop reset to ones) needed a test.
  The equalizer unit testbench now checks every event pulse in every cycle
  and resets the units with a window's last beats inside the loop, which
  kills it.
- Rows 1, 9, 16, 22, 23 and 29 are proved equivalent by
  ``dv/shared/mutants/eqy.py``, with the commands in ``equivalent.txt``.
  Rows 1, 22, 23 and 29 widen or narrow a zero or sign extension that an
  assignment then truncates, and rows 9 and 16 sit in generate branches that
  no instance of the block elaborates. Except for row 1, they change no
  register, so they are proved by SAT on matched registers
  (``--combinational``).
- Rows 3 and 13 are waived in ``waivers.txt`` with their reasons: each
  changes the reset value of a register that is always written before it is
  read.

Runs outside CI
---------------

- ``run_tests.py --seed N`` runs the list with other traffic and channel
  seeds. Scenario rules are checked again by ``mk_case.py`` for each seed.
- ``run_tests.py --verilator`` builds the same testbench under Verilator
  (``dv/bceq/verilator/build.sh``, line and user coverage) and runs the list
  on it, writing ``coverage.dat`` into each case directory.
- ``python3 model/bceq_study.py`` gives the float64 figures that the SNR
  tests are read against.

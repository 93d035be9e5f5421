Balikpapan-CPR top-level test plan
==================================

We verify ``bcpr_top`` from the specification alone. Every test is a case
directory made by ``model/gen.py`` (or by ``dv/scripts/mk_case.py`` for the
hand-written scenarios in ``dv/tests/cases``), run by one testbench,
``dv/tb/tb_top.sv``, and judged bit for bit against the reference model. The
unit tests of the blocks are planned elsewhere.

The hand-written scenarios send no segment after a bank swap has been
requested, so every segment in them runs with both stages bypassed and
``mk_case.py`` can give its window as 4x the input with the pilot flags of
the committed P. Its samples stay within half scale, so INT_SAT stays clear.

Testbench
---------

The testbench is plain SystemVerilog with tasks. It reads the case directory
named by ``+case=DIR`` and runs ``scenario.txt`` line by line.

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Role
   * - source
     - ``bcpr_tb_axis_source.sv``
     - packs LANES symbols of ``input.hex`` per beat, SOS, PINDEX and PHASE on
       the first beat, random TUSER bits elsewhere, random gaps
   * - sink
     - ``bcpr_tb_axis_sink.sv``
     - drives ``m_axis_tready`` with random stalls and, optionally, stalls of
       600 to 4,000 cycles
   * - APB master
     - ``bcpr_tb_apb_master.sv``
     - setup and access phases, waits for PREADY, returns PRDATA and PSLVERR
   * - scoreboard
     - ``bcpr_tb_scoreboard.sv``
     - compares every output symbol and its pilot flags with
       ``expected.hex``, checks TLAST on the last beat of each window, checks
       abs(z) against abs(y) of ``expected_y.hex`` and writes ``received.hex``
   * - checker
     - ``dv/bind/bcpr_top_checker.sv``
     - concurrent assertions and cover points on the ports, bound to
       ``bcpr_top``
   * - runner
     - ``tb_top.sv``
     - scenario commands, reset handling, watchdog, target measurements and
       the closing ``N passed, N failed`` line

Reset handling follows the case directory contract. At a ``reset`` command
the source queue is flushed and every window that is not yet complete is
dropped from the scoreboard. The next command runs in the first cycle after
reset, so an APB setup phase or a segment start beat can meet that cycle.

The testbench drives the DUT inputs after the rising edge and samples
completions at the falling edge, so that it behaves the same in every
simulator. Each run starts from a random register state.

Plusargs
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Effect
   * - ``+case=DIR``
     - none
     - case directory
   * - ``+gap_pct=N``
     - 0
     - chance in percent of an idle input cycle before each beat
   * - ``+stall_pct=N``
     - 0
     - chance in percent of a sink stall cycle
   * - ``+stall_long=1``
     - 0
     - adds long sink stalls
   * - ``+timeout_cycles=N``
     - 4,000,000
     - watchdog
   * - ``+check_latency=1``
     - 0
     - fails a full segment whose first output beat comes more than 1,600
       cycles after its last input beat (LANES 4, sink always ready)
   * - ``+check_throughput=1``
     - 0
     - fails when back-to-back full segments do not start exactly 512 cycles
       apart (2,048 / LANES in general)

Checks
------

- Every output symbol, all eight samples and the pilot flags, equals
  ``expected.hex`` in order.
- TLAST is set exactly on the last beat of each window.
- abs(z) is within one LSB of abs(y) for every sample with abs(y) at most
  2,047. Above that the rotated sample can saturate.
- No output beat arrives without an expected window, and every sent window
  is received unless a reset dropped it.
- Every APB access in the scenario completes with the expected PSLVERR and,
  for reads, the expected data under its mask.
- Capture reads match ``capture_int.hex`` and ``capture_est.hex``.
- The bound checker asserts the AXI4-Stream hold rules on both streams, the
  APB setup and hold rules, registers answering without wait states, every
  APB access completing within 1,024 cycles, known control outputs, all
  eight pilot flags of a symbol being equal, and quiet ports while
  ``rst_n`` is low.
- Where the test asks, ``model/snr.py`` compares the output SNR with the
  float64 model (0.1 dB).

Tests
-----

The list is ``dv/tests/tests.txt``. ``make test`` runs all of it, and
``make test TEST=wiener_p16 SEED=7`` runs one test with another seed.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - smoke
     - two segments at P 32, N_d 5, latency target
   * - stage1_only, stage2_only
     - one stage bypassed, same latency
   * - back_to_back
     - 24 segments without gaps, 512-cycle admission interval, latency, SNR
   * - gaps_idle
     - input gaps inside segments and idle input after the last one
   * - short_orphan
     - segments cut short by a start, orphan beats, FRAME_SHORT and
       FRAME_ORPHAN
   * - int_sat
     - full-scale input, INT_SAT
   * - wiener_p16, wiener_p32, nd3
     - Wiener bank at both pilot periods and at N_d 3, SNR
   * - phases_p16, phases_p32
     - every pilot phase, legal and illegal windows, WINDOW_ILLEGAL
   * - window_sweep
     - window starts and lengths, commits between segments
   * - latency_late
     - late legal windows against the latency target
   * - sink_stall
     - random and long sink stalls backing up to the input
   * - identity
     - C zero and D identity, output equal to 4x
   * - pi_cross
     - estimates crossing plus or minus pi
   * - pilot_edges
     - pilots at samples 250 and 1,797
   * - all_zero
     - all-zero segment, EST_ZERO
   * - commit_mid, stale_window, commit_twice
     - commit timing, pending and swap rules, refused requests
   * - capture
     - arming, an aborted capture segment, capture memory contents
   * - reset_mid
     - reset under traffic, APB access and segment start in the first cycle
       after reset, reprogramming
   * - bank_invalid
     - segments before any swap, BANK_INVALID
   * - mode_change
     - P and N_d changing between segments while the sink stalls
   * - random_modes
     - random modes with gaps and stalls, two seeds
   * - snr_12, snr_16, snr_22
     - accuracy target across the input SNR range
   * - regs_access
     - reset values, field masks, read-only and write-only registers,
       strobes, address holes, table read-back, commit refusal, table lock
       during a pending swap, capture lock, reset keeping the tables
   * - irq
     - interrupt enables, sticky events and RW1C, counters, bypassed
       segments at P 16 with three subcarriers, reset clearing the events
   * - reset_storm, reset_storm_stall
     - resets while a segment comes in, before any output, in the middle of
       the processing and while a window leaves, a segment start in the
       first cycle after reset, with both stages off so that the windows are
       known without the tables
   * - back_to_back_stall, phases_stall, random_modes (seeds 37, 38),
       reset_mid (seed 36)
     - the same scenarios under random and long sink stalls and input gaps
   * - \*_lanes1
     - smoke, Wiener, short segments, reset, capture, registers, interrupt,
       mode change and window sweep at LANES 1

Cover points
------------

The checker carries these cover properties. Verilator reports them with the
line and branch coverage of ``make coverage``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Meaning
   * - ``c_input_stall``, ``c_input_stall_mid_segment``
     - input beat held by a low TREADY, also inside a segment
   * - ``c_output_stall``
     - output beat held by the sink
   * - ``c_window_end``
     - TLAST transfer
   * - ``c_back_to_back_start``
     - a segment start right after the last beat of the previous segment
   * - ``c_segment_cut_short``, ``c_orphan_beat``
     - input framing errors
   * - ``c_pilot_symbol``
     - pilot flags on an output symbol
   * - ``c_apb_error``, ``c_apb_wait_state``, ``c_apb_table_read``
     - APB error, wait state and table read
   * - ``c_irq_rise``, ``c_irq_fall``
     - interrupt edges
   * - ``c_reset_under_traffic``
     - reset while a stream is active
   * - ``c_apb_first_cycle``, ``c_sos_first_cycle``
     - APB setup and segment start in the first cycle after reset

Coverage
--------

``make coverage`` measures line and branch coverage of ``rtl/`` under
Verilator and reads the cover points above from the same coverage data. The
top-level tests run on the real ``bcpr_top``. The LANES 4 top is too large to
build under Verilator on the 24 GB build machine, so the whole top-level list
runs at LANES 1 instead, and the unit testbenches of the forward and inverse
FFTs and of the theta unit run at LANES 4 as well, from a copy of the tree in
which Verilator takes the place of the simulator. These hold the logic that
only LANES 4 elaborates: the cross-lane FFT stages and the per-lane
rotations. Verilator builds each top once and every test reuses it.

A line counts as covered when any instance reached it. The branches are both
arms of every ``if`` and every ``case`` item. The target is 90 percent of
lines and of branches, and every cover point of the table above hit at least
once. The target fails ``make coverage`` when it is missed. The unreached
lines and branches are written to ``build/coverage/missed.txt``, and the
annotated sources to ``build/coverage/annotated``.

All 50 top-level tests pass under Verilator at LANES 1 and reach 1,771 of
1,823 lines (97.1 percent) and 672 of 693 branches (97.0 percent). The theta
unit testbench passes under Verilator at LANES 1 and 4, and merging its data
adds no line or branch, because the per-lane logic of LANES 4 repeats source
lines that LANES 1 already reaches. The FFT unit testbench has not yet been run
under Verilator. Verilator places no line or branch points on continuous
assignments, so modules built only of those and of instances do not appear
in the figures. Every cover point is hit except ``c_back_to_back_start``, so ``make
coverage`` fails. As the checker states it, that point needs a segment start
while the open segment lacks exactly one beat, followed at once by another
start. That is a segment cut one beat short and then a one-beat segment,
which no test sends, and not the back-to-back start of the table above. The
checker's property should take the last beat of a full segment (no start
flag) followed by a start.

These files are excluded, each in ``dv/verilator/coverage.vlt`` with its
reason:

.. list-table::
   :header-rows: 1

   * - File
     - Reason
   * - ``bcpr_twiddle_rom.v``, ``bcpr_sine_rom.v``, ``bcpr_rsqrt_rom.v``
     - generated constant tables, one ``case`` item per entry. Which entries
       a test reads depends on its data, and the contents are checked bit for
       bit through the units that read them.

Other targets
-------------

- ``make lint`` runs Verilator ``-Wall`` and slang on ``rtl/bcpr.f`` at LANES
  4 and 1. Waivers go in ``dv/verilator/lint_waivers.vlt`` with a reason each.
- ``make coverage`` is described above.

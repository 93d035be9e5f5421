Balikpapan-CPR top-level test plan
==================================

We verify ``bcpr_top`` from the specification alone. Every test is a case
directory made by ``model/gen.py`` (or by ``dv/bcpr/scripts/mk_case.py`` for the
scenarios in ``dv/bcpr/tests/cases``), run by one testbench, ``dv/bcpr/tb/tb_top.sv``,
and judged bit for bit against the reference model. The scenarios are
hand-written, except ``dtable_wait.txt``, which
``dv/bcpr/scripts/mk_dtable_wait.py`` writes. Each unit also has a testbench
of its own under ``dv/bcpr/unit``, or ``dv/shared/unit`` for a shared block,
which ``make test`` runs through ``dv/bcpr/scripts/run_units.sh``.

The hand-written scenarios send no segment after a bank swap has been
requested, so every segment in them runs with both stages bypassed and
``mk_case.py`` can give its window as 4x the input with the pilot flags of
the committed P. Its samples stay within half scale, so INT_SAT stays clear.

Testbench
---------

The testbench is plain SystemVerilog with tasks. It reads the case directory
named by ``+case=DIR`` and runs ``scenario.txt`` line by line. The sink and
the APB master are shared with the equalizer testbench in ``dv/shared/tb``,
and this testbench sets the master's ``RANDOM_PROT``.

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
     - ``dv/shared/tb/tb_axis_sink.sv``
     - drives ``m_axis_tready`` with random stalls and, optionally, stalls of
       600 to 4,000 cycles, drawn with ``$urandom``
   * - APB master
     - ``dv/shared/tb/tb_apb_master.sv``
     - setup and access phases driven at the falling edge, a random PPROT,
       waits for PREADY, returns PRDATA and PSLVERR
   * - scoreboard
     - ``bcpr_tb_scoreboard.sv``
     - compares every output symbol and its pilot flags with
       ``expected.hex``, checks TLAST on the last beat of each window, checks
       abs(z) against abs(y) of ``expected_y.hex`` and writes ``received.hex``
   * - checkers
     - ``dv/bcpr/bind/bcpr_top_checker.sv`` and the unit checkers in ``dv/bcpr/bind`` and ``dv/shared/bind``
     - concurrent assertions and cover points on the ports, bound to
       ``bcpr_top``, and every unit checker bound to its unit, as in the unit
       testbenches
   * - runner
     - ``tb_top.sv``
     - scenario commands, reset handling, watchdog, target measurements and
       the closing ``N passed, N failed`` line

Reset handling follows the case directory contract. At a ``reset`` command
the source queue is flushed and every window that is not yet complete is
dropped from the scoreboard. The next command runs in the first cycle after
reset, so an APB setup phase or a segment start beat can meet that cycle.

Scenario commands
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - ``apb_write A D E [S]``
     - writes D at A with strobes S (default F), expects PSLVERR E
   * - ``apb_read A D M E``
     - reads A, expects PSLVERR E and, without an error, D under mask M
   * - ``send I P F N``
     - queues segment I, PINDEX P, PHASE F, its first N symbols
   * - ``orphan N``
     - queues N beats outside any segment
   * - ``wait_sent I N``
     - waits until N symbols of segment I were taken
   * - ``wait_offered I``
     - waits until the start beat of segment I is on the bus
   * - ``wait_done``
     - waits until the source is idle and every window has arrived
   * - ``cycles N``
     - waits N cycles
   * - ``reset N``
     - holds ``rst_n`` low for N cycles and flushes the source
   * - ``apb_reset W A D K N``
     - starts an access (write when W is 1) and holds ``rst_n`` low for N
       cycles from the edge that ends its first K cycles (K = 0 meets the
       setup phase); the access must not complete, and the master ends it at
       the release
   * - ``check_ready_low N``
     - ``s_axis_tready`` was low at the first N edges that sampled ``rst_n``
       high after the last reset
   * - ``check_accept I K``
     - the start beat of segment I was taken at edge K after the last reset
       (edge 0 is the first that samples ``rst_n`` high)
   * - ``sink_hold 1``, ``sink_hold 0``
     - holds ``m_axis_tready`` low, and releases it
   * - ``wait_out_valid``
     - waits until ``m_axis_tvalid`` is high
   * - ``check_events E``
     - reads EVENTS, expects E and clears it
   * - ``irq_check L``
     - ``irq`` equals L two edges later
   * - ``capture_check``
     - reads the capture memory and compares it with ``capture_int.hex`` and
       ``capture_est.hex``

The testbench drives the DUT inputs after the rising edge and samples
completions at the falling edge, so that it behaves the same in every
simulator.

Start state
~~~~~~~~~~~

On the flip-flop build the simulator runs ``bcpr_top`` and everything below
it, the bound checkers included, in two states. Every register and memory
word there starts from a value drawn from the seed of the simulation's first
test, and the testbench around it stays four-state. An X that the RTL
assigns becomes a fixed value inside that part, so the checker's test for
known control outputs cannot fire on this build.

Simulations on the macro build start four-state from X, with no drawn
values. The macro models drive X on their read data outside a read cycle,
and only in a four-state run does that X reach the scoreboard when the
design uses stale RAM output.

Tests that share a table set run in one simulation with a reset between
them, so only the first of them starts from drawn values and the others
from the state that reset leaves. ``run_tests.py --alone`` runs every test in
a simulation of its own instead, so that every test on the flip-flop build
starts from drawn values. Each test then compiles the top and loads its
tables in full, so ``make test`` keeps the chains.

A unit testbench that starts from drawn values names the unit under test
as its two-state part, so the testbench itself stays four-state:

.. list-table::
   :header-rows: 1

   * - Testbench
     - Runs from drawn values
     - Runs from X
   * - seg_buf
     - ``bcpr_seg_buf``, flip-flop store at LANES 4 and 1
     - macro store at LANES 4 and 1
   * - int_fft
     - ``bcpr_int_fft``, every run
     - none
   * - fd_mimo
     - ``bcpr_fd_mimo``, one run at each LANES (seed 4)
     - seeds 1 and 2, and the macro build (seed 3), at each LANES
   * - theta
     - ``bcpr_theta``, every run of the unit
     - sine, cosine and rotation
   * - pilot, wiener
     - ``bcpr_pilot``, ``bcpr_wiener``, every run
     - none
   * - out, regs
     - none
     - every run
   * - fifo (shared)
     - ``bcpr_fifo_pr`` on the flip-flop build, ``bcpr_skid``
     - ``bcpr_fifo_pr`` on the macro build
   * - fft, fft_inv (shared)
     - ``bcpr_fft_fwd`` and ``bcpr_twiddle_rom``, ``bcpr_fft_inv``
     - none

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
  other APB access completing within 4 wait states (a D table access at
  LANES 1 within 1,553), known control outputs, all
  eight pilot flags of a symbol being equal, and quiet ports while
  ``rst_n`` is low.
- The unit checkers assert the handshakes, FIFOs, stream framing and fixed
  latencies inside the block in every top-level test. Every checker is
  disabled in each cycle that samples ``rst_n`` low, the last one included,
  and compares held data with case equality, so a held unknown value passes
  and a change to or from it does not.
- Where the test asks, ``model/snr.py`` compares the output SNR with the
  float64 model (0.1 dB).

Tests
-----

The list is ``dv/bcpr/tests/tests.txt``. ``make test`` runs all of it, and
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
   * - window_sweep_latency
     - the window sweep with another seed and the latency bound checked on
       every window, the illegal ones included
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
   * - reset_sides
     - a reset alone while a segment comes in, while a window waits for a
       stalled sink, on the setup phase of a register write and in the wait
       states of a table read and a table write; registers, counters and
       events cleared, tables kept; ``s_axis_tready`` low in the first
       cycle after every reset, and a start beat offered there taken in the
       second, alone and together with an APB access; orphan beats offered
       in the first cycle after reset
   * - reset_modes
     - segments right after reset on the reset modes (CTRL and WINDOW never
       written, tables loaded, one commit with SWAP), phase 0, both stages
       running and no event raised
   * - pstrb
     - writes with PSTRB 0, 1, 7, B and E to registers (CTRL, WINDOW,
       IRQ_EN, EVENTS, COMMIT, CAPTURE, ID), to words of the C, D and pilot
       tables and to the capture memory, and to an unmapped address: each
       ends with PSLVERR, and read-back, STATUS, EVENTS, ``irq`` and the
       whole capture memory show that nothing changed
   * - capture_cut
     - an armed capture whose segment is cut short by the next start:
       CAPTURE_ARMED and CAPTURE_BUSY before the cut, between the cut and
       the next admission (both set, a capture read refused) and after it,
       and the capture of the next segment; stages bypassed so that the
       estimates follow the input
   * - back_to_back_stall, phases_stall, random_modes (seeds 37, 38),
       reset_mid (seed 36)
     - the same scenarios under random and long sink stalls and input gaps
   * - \*_lanes1
     - smoke, Wiener, short segments, reset, capture, registers, interrupt,
       mode change, window sweep, resets on each side, strobes and the cut
       capture at LANES 1
   * - capture_stall
     - an armed capture over twelve segments, each cut short by the next
       start, while the sink is held: CAPTURE_BUSY set from the first
       admission, then CAPTURE_ARMED set and CAPTURE_BUSY clear while the
       start beat held behind the last admitted segment waits for a store
       slot, with capture reads refused and a second ARM ignored; after the
       release the closing whole segment is captured with CAPTURE_DONE
   * - soak (seeds 59, 60)
     - random modes committed between segments, cut segments, orphan beats,
       idle gaps, random and long sink stalls, the shadow bank written while
       segments flow and a swap committed while the last segment on the old
       bank streams; table access refused while the swap is pending and while
       the bank given up still holds segments
   * - back_to_back_lanes1
     - 24 segments without gaps at LANES 1, 2,048-cycle admission interval,
       SNR
   * - dtable_wait_lanes1
     - D table writes and read-backs on the shadow bank while windows of
       1,548 symbols pass stage 2 at LANES 1. No swap is made, so the windows
       run bypassed and still read the table. Seven windows come one at a
       time, with the accesses started one cycle later for each, so that one
       access meets a window's first table read and waits 1,553 wait states,
       the bound. Two more windows then pass stage 2 as close together as
       the output credit allows, and every access is served between them
   * - smoke_macros, back_to_back_macros, capture_macros,
       wiener_p16_lanes1_macros
     - the same scenarios on the macro build, where a RAM's read data is
       held only until its next write or disabled cycle
   * - dtable_wait_s2_lanes1
     - the same with both stages running, on the longest window legal at
       P 16 and N_d 3 (1,520 symbols), whose first table read meets one
       access that then waits 1,525 wait states

Runs outside CI
---------------

Two runs of the whole list are not part of ``make test``. We made each once
on the RTL as committed, two simulations of two threads each at a time,
while other jobs shared the machine. The ``--alone`` run starts every test on
the flip-flop build from drawn values in a simulation of its own, and the
four tests on the macro build from X. The ``--macros`` run puts every test
on the macro build, where the behavioural macro models check that no RAM
output is used after its read cycle, and every simulation starts from X.

.. list-table::
   :header-rows: 1

   * - Command
     - Simulations
     - Tests
     - Passed
     - Failed
     - Wall time
   * - ``run_tests.py --alone --jobs 2``
     - 68
     - 68
     - 68
     - 0
     - 2,495 s
   * - ``run_tests.py --macros --jobs 2``
     - 11
     - 68
     - 68
     - 0
     - 699 s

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
   * - ``c_apb_d_wait_bound``
     - a D table access at LANES 1 waiting exactly the bound of 1,553 wait
       states

``tb_top.sv`` carries four more for the reset and strobe scenarios:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Meaning
   * - ``c_reset_output_stalled``
     - reset while an output beat waits for the sink
   * - ``c_reset_apb_setup``, ``c_reset_apb_wait``
     - reset on an APB setup phase and in an APB wait state
   * - ``c_apb_partial_strobe``
     - a write with PSTRB other than 0xF ending with PSLVERR

``dv/bcpr/bind/bcpr_regs_timing_checker.sv`` holds the register and capture
timing of the specification: SEG_IN counting in the second cycle after an
admission and the active modes in the first, CAPTURE_DONE set in the cycle
after CAPTURE_ARMED and CAPTURE_BUSY clear, an ARM in an admission cycle
taking the following segment, and every capture word taken before a reset
written to the memory. Each assertion fired on a one-cycle shift planted in
a scratch copy. It carries three cover points:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Meaning
   * - ``c_seg_in_with_commit``
     - SEG_IN counting an admission that applied a commit
   * - ``c_capture_done``
     - a capture completing
   * - ``c_capture_int_at_reset``
     - an intensity row taken in the cycle before a reset

Two more, c_capture_est_at_reset (an estimate row taken in the cycle before
a reset) and c_arm_at_admission (an ARM written in an admission cycle), are
reached by no top-level test, so they stay out of this table and out of the
cover points that ``make coverage`` requires. Their assertions fired only in
a scratch testbench of the capture unit.

Coverage
--------

``make coverage`` measures line and branch coverage of ``rtl/`` under
Verilator and reads the cover points above from the same coverage data.
Every test of the top-level list runs on the real ``bcpr_top`` at LANES 1.
Fourteen of the tests listed at LANES 4 run at LANES 4 as well, in one
simulation, and ``dv/bcpr/verilator/coverage_skip.txt`` names the others with
their reason. We ran the whole LANES 4 list once under coverage. It took 37
CPU minutes against 9 for the fourteen, and the merged lines, branches and
cover points were the same. The theta unit testbench at LANES 1 and 4 and
the FFT unit testbench at LANES 4 run under Verilator too. Verilator builds
each top once and every test reuses it, and the tests on the macro build run
in the simulator only.

Under Verilator the top-level tests start from random values by Verilator's
own options (``--x-initial unique`` and ``+verilator+rand+reset+2``, seeded
with the simulation's first test), which cover every variable without an
initial value, the testbench's included. The unit testbenches under
Verilator start every such variable at zero.

Verilator splits its output into functions of at most 500 statements and
files of at most 5,000. Without this the LANES 4 top holds single functions
of several megabytes, and its compile had built 2 of its 9 parts after 15
minutes. Split, the LANES 4 build takes 215 s on four jobs. We do not use
hierarchical Verilation, because Verilator 5.052 wrote counts near 10^10 for
the coverage points inside a hierarchical block.

A line counts as covered when any instance of either build reached it. The branches are both
arms of every ``if`` and every ``case`` item. The target is 90 percent of
lines and of branches, and every cover point of the table above hit at least
once. The target fails ``make coverage`` when it is missed, and so does
coverage recorded under a path outside ``rtl/``. The unreached lines and
branches are written to ``build/coverage/missed.txt``, and the annotated
sources to ``build/coverage/annotated``. Verilator places no line or branch
points on continuous assignments, so modules built only of those and of
instances do not appear in the figures, and it counts the lines of constant
functions that are evaluated only at elaboration.

Processes of the testbench that wait on clock edges drive each signal at
most once per time step, because Verilator 5.052 can keep the first of two
nonblocking writes to one signal in one step where the standard keeps the
last.

These files are excluded, each in ``dv/bcpr/verilator/coverage.vlt`` with its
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

- ``make lint`` runs Verilator ``-Wall`` and slang on ``rtl/bcpr/bcpr.f`` at LANES
  4 and 1. On the macro build, with the macro models of ``dv/shared/models``,
  Verilator runs at LANES 1 and slang at LANES 4 and 1. It also checks the
  Verible format of the RTL and the bound checkers. Waivers go in
  ``dv/bcpr/verilator/lint_waivers.vlt`` with a reason each.
- ``make coverage`` is described above.

Formal proofs
-------------

``make formal`` runs every task in ``formal/bcpr/formal.mk`` with SymbiYosys and
fails on anything but PASS. A bounded task states its depth in its ``.sby``
file, and a cover task fails on an unreached cover.

The output latency bound (1,600 cycles at LANES 4 from a segment's last input
beat to its first output beat, sink ready) is built from the stage terms
below. Each proved term is an immediate assertion in a harness under
``formal/bcpr/``. Most proofs run at reduced sizes through
``formal/bcpr/bcpr_defines_small.vh``; the pilot and Wiener terms are proved at
full size with their data paths left out, since every data path is a fixed
pipeline and only the control decides when a beat leaves.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles at full size (LANES 4)
     - How it is obtained
   * - last input beat to last ``fft_in`` beat
     - 2
     - proved, ``latency_seg_buf.bmc`` (N = 32, depth 40)
   * - last ``fft_in`` beat to last bin
     - exactly 558
     - proved for every block, any input gaps, ``int_fft.prove`` (N = 128,
       k-induction, exactly 61 there)
   * - last bin to spectrum slot complete
     - at most 152
     - proved for any gaps in the bins, ``latency_fd_mimo.slot_full`` (full
       size, k-induction, run by ``make formal-full`` since it takes 15 to 20
       minutes) and ``latency_fd_mimo.slot`` (N = 256, k-induction, at most
       40 there); ``latency_fd_mimo.slot_full_tight`` fails with the bound at
       151
   * - slot complete to first spectrum read
     - exactly 5
     - ``latency_waits.prove`` (full size, k-induction) for every slot of a
       stream completing at least 512 cycles apart, ``latency_theta.bmc``
       for one segment
   * - first spectrum read to first theta
     - 3 + 558
     - 3 proved in ``latency_theta.bmc`` with the inverse FFT as a contract;
       558 proved for the core at full size in ``latency_fft_inv.prove``
       (every block's last beat, any input gaps, k-induction) and
       ``latency_fft_inv.gapless`` (first beat, blocks without gaps,
       k-induction)
   * - first theta to stage-2 start
     - exactly 6
     - ``latency_waits.prove`` over the same stream,
       ``latency_waits.prove_small`` (N = 16, k-induction) and
       ``latency_theta.bmc``
   * - stage-2 start to first y beat
     - 9
     - ``latency_theta.bmc``
   * - first y to first w
     - at most 47
     - ``latency_pilot.prove`` (full size, k-induction): exactly
       floor(s / 4) - m / 4 + 7 + D, with D the y delay of 6 to 20 beats by P
       and N_d
   * - w to z
     - exactly 24
     - ``latency_wiener.prove`` (full size, k-induction)
   * - z beat to its m_axis beat
     - at most 8 (7 at LANES 1)
     - ``latency_out.prove4`` and ``latency_out.prove`` (full output FIFO,
       k-induction)

The terms add up to 1,372 cycles at LANES 4. The stage-2 hold per segment is
9 + span + 61 cycles, at most 458, and a theta FIFO reservation is held at
most 951 cycles, so neither the stage-2 start nor the theta FIFO room check
waits when slots complete at least 512 cycles apart. ``latency_waits.prove``
proves this at full size. A slot that completes sooner after the previous one
waits for the previous read to end. We argue, without a proof, that its first
read still follows its last bin by at most 157 cycles. The bound therefore
rests on that argument, on the bounded depths above, and on a full-size
pairing proof that ``make formal-full`` runs by hand rather than
``make formal``.

The proved terms, their harnesses and checkers:

.. list-table::
   :header-rows: 1

   * - Task
     - Property
     - Bound checker
   * - ``latency_seg_buf.bmc``
     - every last ``fft_in`` beat exactly two cycles after a segment's last
       input or padding beat, a cut segment's within N / LANES + 1 cycles of
       the cut, admit one cycle after the start beat is taken or leaves the
       hold, the first ``fft_in`` beat one cycle after admit
     - ``dv/bcpr/bind/bcpr_seg_buf_latency_checker.sv``
   * - ``int_fft.prove``
     - every block's last bin exactly 61 cycles after its last beat, any
       input gaps
     - ``a_bin_latency`` in ``dv/shared/bind/bcpr_fft_checker.sv`` (558 at LANES 4,
       2,094 at LANES 1)
   * - ``latency_fd_mimo.slot``, ``latency_fd_mimo.slot_full``
     - every segment's ``spec_done`` at most N / 16 + 24 cycles after its
       last bin (40 at N = 256, 152 at full size), any gaps in the bins, with
       the arithmetic blocks left out; with gapless bins
       ``latency_fd_mimo.slot_cover`` reaches 40 and
       ``latency_fd_mimo.slot_full_tight`` exceeds 151
     - none
   * - ``latency_fd_mimo.issue``, ``latency_fd_mimo.done``
     - at N = 32, last pair issued within 11 cycles of the last bin,
       ``spec_done`` exactly 15 cycles later
     - none
   * - ``latency_theta.bmc``
     - slot complete to first spectrum read within 5, first read to first
       inverse FFT output within 3 + L, first theta to stage-2 start within
       6, stage-2 start to first y beat within 9
     - none
   * - ``latency_fft_inv.prove``, ``latency_fft_inv.gapless``
     - every block's last output beat exactly 558 cycles after its last input
       beat, any input gaps; for a block without gaps, the output block is
       without gaps and its first beat leaves exactly 558 cycles after the
       first input beat (full size, LANES 4, data path cut)
     - none
   * - ``latency_waits.prove``, ``latency_waits.prove_small``
     - the read of every slot starts exactly 5 cycles after ``spec_done`` and
       stage 2 exactly 6 after the segment's first theta, over an unbounded
       stream with slots at least 512 cycles apart (full size) or 16
       (N = 16); it fails at 4 and 5
     - none
   * - ``latency_waits.feed``, ``latency_waits.feed_slack``,
       ``latency_waits.stage2``
     - no read wait with slots at the admission interval and no stage-2
       wait, over five or three segments at reduced sizes
     - none
   * - ``latency_pilot.prove``
     - first w beat exactly floor(s / 4) - m / 4 + 7 + D cycles after the
       first y beat, window beats gapless, ``s2_idle`` back the cycle after
       the last w beat
     - ``a_first_w_latency`` in ``dv/bcpr/bind/bcpr_pilot_checker.sv``
   * - ``latency_wiener.prove``
     - every w beat leaves as a z beat 24 cycles later with its marks
     - ``dv/bcpr/bind/bcpr_wiener_checker.sv``
   * - ``latency_out.prove``, ``latency_out.prove4``
     - every z beat is on m_axis within 7 cycles at LANES 1 and 8 at LANES 4
       with the sink ready (it fails at 6 and 7), full output FIFO
     - ``dv/bcpr/bind/bcpr_out_latency_checker.sv``, for a window's first beat
       once the earlier windows have left
   * - ``latency_out.bmc``, ``latency_out.bmc4``
     - the watched sample leaves on the output beat the count gives, FIFO of
       8 beats, depth 24
     - none

Every proved bound is tight: with one cycle less the proof fails, or a cover
reaches the bound. Each checker was run once with a tightened bound to check
that it fires.

Mutants
-------

``dv/bcpr/mutants/mutants.tsv`` holds the one-line faults with the test that must
catch each, and ``make mutants`` runs the rows of the units listed in
``dv/bcpr/mutants/units.txt``. ``dv/shared/mutants/run.py`` first runs every test on an
unmutated copy of the tree. It then applies each fault to its own copy, lints
the mutated module and the unit top, and runs the test there. The outcomes
are as follows:

- A failing test kills the mutant, and a watchdog expiry counts as a kill.
- A wall-clock time-out (``--timeout``, 600 s) is undecided and fails the run.
- A row whose line is gone or whose mutant does not build is reported as
  leaving the table and fails the run until it is taken out. A line that
  moved is found by its text when that text occurs once in the file.
- A test that fails on the unmutated tree makes its rows undecided.
- A survivor fails the run unless it is proved equivalent (listed with its
  proof command in ``equivalent.txt``), waived in ``waivers.txt`` (two at
  most) or listed in ``known_survivors.txt``.

The job count defaults to the machine's core count (``--jobs``).

A later draw only adds rows. ``dv/shared/mutants/draw.py`` numbers them after the
last row, skips every line already in the table, takes half of each unit's
count from control lines, and seeds ``shuf`` from the first new row number
unless ``--seed`` is given. For example, four new int_fft rows are drawn from
the unit's current files with::

   python3 dv/shared/mutants/draw.py --block bcpr --unit int_fft=4=unit:int_fft=FILE,FILE,...

``dv/shared/mutants/eqy.py ID`` proves a mutant equivalent to the original module
with eqy. Each partition is proved by k-induction with the solver (depth 8).
A register whose reset value is mutated is left out of the matching
(``--nomatch``), together with any register its argument needs, so that its
partition is proved sequentially. ``--source`` and ``--line`` take the
original file from elsewhere, for a row whose line has moved.

Rewrites
--------

The house-style rewrite of the RTL (register names ending in ``_reg``,
output ports driven from registers, the pilot estimate sums as one adder and
the D table's lane index as a mask) was proved to leave the logic unchanged,
module by module, between the commit before it and the commit that ends it.
Most modules were proved with eqy. ``dv/bcpr/scripts/prove_rewrite.py BASE MODULE
NAME=VALUE ...`` proved the three that eqy did not finish or that had new
arithmetic. It cuts every register into an input and an output, pairs the
registers of the two versions by name, and proves that their next values and
outputs agree, which makes the two equal from any common start. ``--macros``
does the same on the macro build, with the macros as black boxes paired by
instance. It is run by hand, not in CI. Each proof was shown to fail once on
a scratch copy with a planted fault. bcpr_fft_dit_w8 was later replaced by
the rotation stages of the radix-2^4 cores, which the FFT unit testbenches
check bit for bit against the model.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Builds
     - Time
   * - bcpr_fft_dit_w8
     - LANES 4 and 1, TRANSFORMS 2, STAGE 4, 7 and 10
     - flip-flop and macro
     - 4 to 154 s each
   * - bcpr_pilot
     - LANES 4 and 1
     - flip-flop and macro
     - 26 to 80 s each
   * - bcpr_wiener_dtable
     - LANES 4 (its only build)
     - flip-flop, read by the Yosys Verilog frontend because slang's
       elaboration of the table did not fit in 4 GB
     - 1,455 s

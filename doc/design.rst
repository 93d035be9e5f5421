Balikpapan-CPR design notes
===========================

We build the slice as eight units in a chain, with the registers beside it.
Every unit is written for LANES of 1 or 4, and the top passes LANES down.
The arithmetic of every unit is fixed, bit for bit, by the interface
specification, section Arithmetic. This note covers what passes between the
units, the buffers between the stages and the flow-control rules.

Block diagram
-------------

::

   s_axis -> seg_buf --beats--> int_fft --bins--> fd_mimo --> spectrum slots (3)
               | store (5 slots)                                      |
               +<------ rotation read ------ theta: 2 IFFTs, theta FIFO,
                                             sine table, stage-1 rotation
                                                      | y
               m_axis <-- out <-- wiener <-- pilot <--+
                                                regs: APB, modes, tables,
                                                capture, events, irq

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - bcpr_seg_buf
     - input framing, admission, window legality, the segment descriptor,
       the five-slot store and its rotation read port
   * - bcpr_int_fft
     - intensities with saturation, two-for-one packing, two forward FFTs
       built from elastic stages
   * - bcpr_fd_mimo
     - pairing of bins k and N - k, unpacking, the 4x4 product from the C
       table, the linear phase, repacking, three spectrum slots
   * - bcpr_theta
     - two inverse FFTs, overlap-save discard, theta FIFO, sine table,
       stage-1 rotation, the stage-2 start rule
   * - bcpr_pilot
     - pilot positions, QPSK conjugation against the pilot table, the ring
       of N_d + 1 estimates per component, the y delay
   * - bcpr_wiener
     - the 8x8xN_d real-tap bank from the D table, normalization, final
       rotation
   * - bcpr_out
     - window selection with lane realignment, pilot flags, TLAST, the
       output FIFO and its credits
   * - bcpr_regs
     - APB4 slave, staged and pending modes, bank swap, table routing,
       training capture, events, interrupt

Shared blocks sit in their own files: the one-port RAM wrapper
(``bcpr_ram_sp``), a FIFO on paired rows of one-port RAM
(``bcpr_fifo_pr``), a skid buffer (``bcpr_skid``), the FFT cores and their
butterflies, the complex multiplier, and the generated twiddle, sine and
reciprocal square root tables.

Segment descriptor
------------------

bcpr_seg_buf forms a descriptor for every admitted segment and presents it
with the segment's last beat, when it is known whether the segment was
aborted. Each unit passes it on with the segment. Field positions are in
``bcpr_defines.vh``.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - SEQ
     - admission number modulo 16
   * - BANK
     - table bank the segment reads
   * - S1, S2
     - effective stage enables: committed enable, not aborted, legal window
       and BANK_VALID
   * - NSUB, P32, ND5, START, LEN
     - committed modes
   * - PINDEX, PHASE
     - from the segment's first beat
   * - ABORTED, ILLEGAL
     - error flags
   * - FIRST, LAST
     - m and e, the samples stage 1 delivers
   * - STORE_SLOT, SPEC_SLOT
     - store slot (0 to 4) and spectrum slot (0 to 2), allocated round robin

Internal streams
----------------

Every stream below is valid-tagged and has no ready: past the point where a
segment is started, the datapath runs at a fixed latency. A descriptor output
is valid on the beat marked first (on int_desc, on the beat marked last) and
held until the next segment's first beat.

.. list-table::
   :header-rows: 1

   * - Stream
     - From, to
     - Content
   * - fft_in
     - seg_buf, int_fft
     - every beat of the admitted segment in order, 2,048 / LANES beats,
       inactive subcarriers zeroed, zero padding beats of an aborted segment
       included; desc with the last beat
   * - bin
     - int_fft, fd_mimo
     - 2,048 / LANES beats in bit-reversed order: lane t of beat b is bin
       bitrev_11(LANES b + t); FFT0 in bin_data0, FFT1 in bin_data1, lane t
       at bits [36t +: 36], real in the low 18 bits
   * - int
     - int_fft, regs
     - I16 of every symbol, lane t subcarrier q at bits [64t + 16q +: 16],
       at a fixed latency from fft_in
   * - spectrum read
     - theta, fd_mimo
     - request slot and beat b; ``BCPR_SPEC_RD_LAT`` cycles later lane t holds
       Y[bitrev_11(LANES b + t)], lane t at bits [48t +: 48], real low
   * - store read
     - theta, seg_buf
     - request slot and beat b; ``BCPR_STORE_RD_LAT`` cycles later the input
       beat b of that segment
   * - y
     - theta, pilot
     - samples m to e after stage 1, one beat every cycle without gaps,
       y_index the symbol of lane 0, sample layout as the output port
   * - w
     - pilot, wiener
     - the beats holding window symbols, one per cycle without gaps; per lane
       the in-window flag, pilot flag, row r and estimate slots 0 to 4 (lane
       t, component c, slot j at bits [26 (40t + 5c + j) +: 26], real low;
       slots 0 and 4 zero at N_d = 3)
   * - z
     - wiener, out
     - the w beats after stage 2, at a fixed latency
   * - cap
     - pilot, regs
     - one pulse per pilot from m to e with its eight estimates (component c
       at bits [26c +: 26]), the pilot number n and SEQ

Table ports (c, d, p) use a request and acknowledge handshake. The requester
holds ``req``, ``we``, ``addr`` and ``wdata`` until ``ack`` is high for one
cycle, and read data is valid with ``ack``. The owning unit applies the
access to the bank given by ``tbl_bank``, which is always the shadow bank.

Flow control
------------

.. list-table::
   :header-rows: 1

   * - Boundary
     - Buffer
     - A segment may start when
   * - input to store
     - five store slots
     - a store slot is free and a spectrum credit is left
   * - forward FFTs to fd_mimo
     - pairing buffer, then three spectrum slots
     - reserved at admission; a credit returns when the IFFT read of a slot
       begins (``spec_release``)
   * - spectrum slot to IFFTs
     - theta FIFO, two whole segments
     - the slot is complete and the theta FIFO has room for samples m to e
   * - theta FIFO and store to stage 2
     - output FIFO, one maximal window
     - theta for the segment has started, ``out_credit`` covers W / LANES
       beats and ``s2_idle`` shows that the previous segment has left
       bcpr_pilot
   * - output FIFO to m_axis
     - AXI4-Stream
     - TVALID and TREADY

The forward FFT stages are elastic: each stage's delay memory is a FIFO that
takes the new segment's samples as they arrive and drains the previous
segment's tail every cycle, so a segment's last bin leaves a fixed time after
its last beat whatever the input does next.

theta pulses ``s2_start`` with ``s2_beats`` = W / LANES when it starts the
rotation read of a segment, and bcpr_out subtracts the beats from its credit
in the same cycle. bcpr_pilot holds ``s2_idle`` low from the cycle after it
receives a y beat until the cycle after its last w beat of the segment, and
theta starts the next segment's y stream only when ``s2_idle`` is high and at
least two cycles have passed since its previous y beat. This keeps the
estimate ring and the y delay of one segment from mixing with those of the
next when P or N_d changes between them.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Array
     - Size at LANES 4
     - Access
   * - store
     - 5 x 2,048 x 8 x 20 bits
     - one writer and one reader, each slot owned by one of them
   * - FFT stage delays
     - about 2,048 complex per FFT
     - one push and one pop per cycle per lane
   * - pairing buffer
     - 512 beats held, then a queue of 72 pairs
     - a hold RAM with one access per cycle, then a paired-row queue that
       takes a push and a pop in the same cycle
   * - spectrum slots
     - 3 x 2,048 x 2 complex, 24-bit
     - written in pair order, read in bit-reversed order, banked
   * - theta FIFO
     - 2 x 2,048 x 4 x 12 bits
     - one-port RAM with paired rows
   * - output FIFO
     - 387 beats of 768 bits
     - one-port RAM with paired rows
   * - C, D, pilot tables
     - two banks each
     - datapath reads the segment's bank, APB the shadow
   * - capture
     - 4,096 + 1,024 words
     - written by one segment, read by the APB afterwards

The RAM wrapper maps every array over 4,096 bits to the PDK's one-port
macros, which have no write mask. An array that must be read and written in
the same cycle is built from paired rows, separate banks or flip-flops. The D
table is read 1,280 taps wide every cycle, so at LANES 4 both of its banks
are flip-flop arrays.

Latency
-------

The figures below are the unit latencies at LANES 4 as the unit testbenches
measure them. The forward FFT cores take 551 cycles from a block's last beat
to its last bin, and the inverse cores 560 cycles from their last input to
their last output.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - last input beat to last bin (bcpr_int_fft)
     - 555
   * - last bin to spectrum slot complete (bcpr_fd_mimo)
     - at most 153
   * - slot complete to first theta written (bcpr_theta)
     - 569
   * - stage-2 start to first y beat (bcpr_theta)
     - 9
   * - y to w (bcpr_pilot), by P and N_d
     - 13 (16, 3) to 27 (32, 5)
   * - w to z (bcpr_wiener)
     - 33

The stage-2 start also waits for the y delay of the window's first pilots, so
the first output beat follows the last input beat by about 1,340 to 1,400
cycles in the top-level tests, against the 1,600-cycle limit.

Pipelining
----------

Every multiplier is registered at its inputs and outputs, and a pipeline
stage holds one multiply or one carry-propagate add (1.5 ns and 1.1 ns at the
slow corner against a 2.25 ns clock). Longer sums are carry-save trees that
end in one carry-propagate add, and a pre-add before a multiply has its own
stage.

Implementation
--------------

Synthesis and block timing
~~~~~~~~~~~~~~~~~~~~~~~~~~

We synthesize the LANES 4 build at the slow ASAP7 corner against the 2.25 ns
clock, unit by unit, with every array over 4,096 bits on the one-port
macros. bcpr_wiener is too large for one run, so its D table and its tap
multiply-accumulate block are synthesized apart and stay black boxes in the
run of the rest of the unit. The top is synthesized with all eight units as
black boxes. ``make synth`` then links every netlist into the whole block
and times it in one run with the block constraints, so that the paths
between parts and between units are timed as well. Its summary gives, for
each unit, the worst setup slack of its own run, cells, registers, macros
and multipliers, and for the linked block the worst slack and the worst
endpoints and paths between units.

Multipliers are counted as the products of two signals that remain in the
word-level design after optimization. Products by constants, which become
sums, are left out, and so are products that the RTL writes out as rows of
partial products into a carry-save tree (the Wiener taps), which synthesis
reads as adders.

The block constraints (``syn/bcpr.sdc``) give every port 40 percent of the
cycle outside the block and at least 20 ps of hold margin. Port delays are
given against a virtual clock of the same period, which the router gives the
arrival of the block's own tree. There is one timing exception, in
``syn/bcpr_synth.sdc``: before placement the reset input is a false path,
because its tree is built only in layout.

Layout
~~~~~~

The layout build is LANES 1. The block is well over 40,000 cells at LANES 1,
so we lay it out unit by unit, each from the same configuration
(``pnr/config.mk``) and the block constraints. The floorplan is sized by a
30 percent utilization so that the 166 um tall 2048x39 macros fit the
smaller units. Hold is repaired once more after the clock tree with a larger
buffer budget (``pnr/post_cts.tcl``), because every port of a unit has a
hold check. Sign-off is at the slow (WC) and fast (BC) corners.
``pnr/check_layout.py`` reads the flow's reports and fails a unit on any
router DRC or antenna violation, an unrouted net, negative setup or hold
slack at either corner, or a report it cannot find or parse.

Each routed netlist is proved equal to the RTL of its unit. One top-level
test runs on the synthesized LANES 1 netlist of the whole block, with every
register starting unknown, and a bound checker
(``pnr/gate_sim/bcpr_gate_checker.sv``) requires every control output to be
known from the second clock of reset on.

Results
~~~~~~~

The LANES 4 figures below are those of ``make synth``, each unit from its
own runs at the slow corner. bcpr_wiener adds up the run of the unit without
its D table and tap blocks, the D table and 32 tap blocks. Slack is that of
the synthesis reports, on wires estimated by fan-out.

.. list-table::
   :header-rows: 1

   * - Unit (LANES 4)
     - Worst setup slack (ps)
     - Cells
     - Registers
     - Macros
     - Multipliers
   * - bcpr_seg_buf
     - +307.3
     - 9,142
     - 2,042
     - 30
     - 0
   * - bcpr_int_fft
     - +98.0
     - 278,728
     - 44,699
     - 22
     - 336
   * - bcpr_fd_mimo
     - +68.4
     - 219,826
     - 33,934
     - 98
     - 642
   * - bcpr_theta
     - -6.6
     - 452,701
     - 72,009
     - 24
     - 388
   * - bcpr_pilot
     - +597.5
     - 65,640
     - 18,286
     - 7
     - 0
   * - bcpr_wiener
     - +38.0
     - 4,149,000
     - 632,251
     - 7
     - 32
   * - bcpr_out
     - +382.0
     - 33,699
     - 9,342
     - 7
     - 0
   * - bcpr_regs
     - +220.8
     - 3,514
     - 791
     - 4
     - 0
   * - block
     -
     - 5,212,250
     - 813,354
     - 199
     - 1,398

The linked block of 5.2 million cells (522 MB of netlists) has not been
timed, so the paths between units and between the parts of bcpr_wiener are
not yet known. Its reading ran out of memory at 7.6 GB under an 8 GB limit,
and was stopped twice more at about 9 GB, still reading, when the shared
machine ran short of memory. The D table alone is 1.88 million of the cells.

The LANES 1 units are laid out by ``make pnr PNR_UNIT=...`` (``make pnr-all``
runs them all). Cells are those of synthesis, and the slacks are on
extracted wires after routing. Every unit below has no router DRC or antenna
violation and no unrouted net. The routed netlists of all but bcpr_theta are
proved equal to their RTL. The proof of bcpr_theta was stopped unfinished after
17 minutes, so it counts as a failure. bcpr_seg_buf, bcpr_fd_mimo and bcpr_theta were laid out with the repair
after detailed route, the others before it was added to the flow.

.. list-table::
   :header-rows: 1

   * - Unit (LANES 1)
     - Cells
     - Setup slack WC / BC (ps)
     - Hold slack WC / BC (ps)
     - Layout time (s)
     - Sign-off
   * - bcpr_regs
     - 2,729
     - +227.0 / +684.9
     - +50.2 / +8.9
     - 63
     - pass
   * - bcpr_seg_buf
     - 2,712
     - +1.8 / +51.1
     - -241.1 / -277.1
     - 666
     - fails hold
   * - bcpr_out
     - 8,549
     - +226.4 / +656.9
     - +54.8 / +10.5
     - 233
     - pass
   * - bcpr_pilot
     - 44,809
     - +244.1 / +693.2
     - +51.4 / +11.9
     - 1,065
     - pass
   * - bcpr_fd_mimo
     - 64,289
     - +254.9 / +573.5
     - +28.9 / +5.6
     - 1,241
     - pass
   * - bcpr_int_fft
     - 109,499
     - +354.0 / +727.0
     - +58.3 / +13.0
     - 1,082
     - pass
   * - bcpr_theta
     - 170,924
     - +390.4 / +722.4
     - +47.2 / +8.2
     - 434
     - pass
   * - bcpr_wiener
     - 593,510
     -
     -
     -
     - not run

The hold misses of bcpr_seg_buf are both on one path, from
``s_axis_tuser[0]`` (the segment start bit) through the unit to
``s_axis_tready``. Both ends are timed against the virtual clock, whose one
latency spans the trees of both corners (216 to 548 ps), so a path from port
to port needs more delay for hold than it can have for setup. Ready must not
depend on the beat's own inputs for this to close.

The one top-level test on the synthesized LANES 1 netlist (``make pnr-gates``,
smoke_lanes1) passes all 32,568 checks of the testbench, with both windows and
a latency of 4,932 to 4,941 cycles. It still fails, because ``m_axis_tlast``
is unknown for 195,087 cycles after reset. TLAST is a bit of the output skid
buffer's data register, which has no reset, so it stays unknown until the
first beat leaves.

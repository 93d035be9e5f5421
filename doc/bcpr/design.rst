Balikpapan-CPR design notes
===========================

We build the slice as eight units in a chain, with the registers beside it.
Every unit is written for LANES of 1 or 4, and the top passes LANES down.
The arithmetic of every unit is fixed, bit for bit, by the interface
specification, section Arithmetic.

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

bcpr_seg_buf hands each admitted beat to bcpr_int_fft in the cycle it writes
the beat to the store, so the intensities need no store read. The store is
read once per segment, by the stage-1 rotation.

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

bcpr_seg_buf drives ``s_axis_tready`` from a register. The next value is
decided from the open, padding and hold state and from the slot and credit
counts after the cycle's own start beat and releases. Between segments ready
is high only when a segment can be admitted, so a start beat taken there is
always admitted, and a start beat right after a segment's last beat costs no
cycle. A start beat that cuts a segment is taken into a one-beat hold
register while the rest of the cut segment is padded. It leaves the hold in
the first cycle after the padding in which a slot and a credit are free, and
ready stays low until then.

We register ``admit``, so no input port of the block reaches bcpr_regs, or
any other output of bcpr_seg_buf, through logic. ``admit`` rises in the cycle
after the start beat is taken or leaves the hold. bcpr_seg_buf samples
``cfg_next`` in that cycle, which is also the cycle in which bcpr_regs applies
the pending modes and the bank swap, so the modes and bank a segment carries
always match what bcpr_regs applied and counts. The slot and credit are
counted when the start beat is taken, so ready is still decided a cycle
ahead. NSUB is known only in the cycle of ``admit``, so every beat is masked
one register stage after it is taken, and a segment's last input beat
reaches ``fft_in`` two cycles later. We chose this over a register on the
input beat, which would also have delayed the ready and hold decisions by a
cycle and would have needed a second hold entry.

The forward FFT stages are elastic: each stage's delay memory is a FIFO that
takes the new segment's samples as they arrive and drains the previous
segment's tail every cycle, so a segment's last bin leaves a fixed time after
its last beat whatever the input does next. Input gaps only put gaps in the
bin stream.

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
     - a hold RAM of 128 beats, then a queue of 72 pairs
     - a hold RAM with one access per cycle, then a paired-row queue that
       takes a push and a pop in the same cycle
   * - spectrum slots
     - 3 x 2,048 x 2 complex, 24-bit
     - written in pair order, read in bit-reversed order, banked
   * - theta FIFO
     - 2 x 2,048 x 4 x 12 bits
     - one-port RAM with paired rows
   * - output FIFO
     - 387 beats of 773 bits (data, four pilot flags and last)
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

Every RAM user relies only on what any one-port SRAM gives: read data is
valid in the cycle after an enabled read and in no other cycle. A write cycle
may change the output, and a cycle with the enable low leaves it undefined.
Where a word is needed later, as the odd beat of a pair in the pilot and
Wiener delay lines or the upper half of the C row at LANES 1, we register it
in the cycle it arrives. The testbench's macro models keep to this rule and
drive unknown read data after a disabled cycle, so a late use fails in a
simulation of the macro build.

Forward FFT cores
-----------------

The forward FFTs are the shared core ``bcpr_fft_fwd`` of "Shared FFT cores"
at W = 18. It is a chain of radix-2 butterflies with single delay feedback,
taken as radix-2^4 groups of 4, 4 and 3 stages that start at stages 0, 4 and
8. At LANES 4 the four lanes run the half-spans 1,024 down to 4 in lockstep
and share one delay memory word per stage. The half-spans 2 and 1 pair lanes
within a beat (``bcpr_fft_dif_lanes``). At LANES 1 all eleven stages use
delay feedback. Points enter in natural order and bins leave in bit-reversed
order.

The factor after a butterfly depends on the stage's phase in its group:

.. list-table::
   :header-rows: 1

   * - Phase
     - Stages
     - Factor
     - Cycles
     - Real multipliers per lane
   * - 0
     - 0, 4, 8
     - -j on the last quarter of the group, applied by the next stage
     - 2
     - 0
   * - 1
     - 1, 5, 9
     - (K, -K) and (-K, -K) by shift and add, -j (m = 2) applied by the next
       stage
     - 5
     - 0
   * - 2
     - 2, 6
     - the W16 factors W(128 m) by shift and add, -j (m = 4) applied by the
       next stage
     - 5
     - 0
   * - 2
     - 10
     - none
     - 2
     - 0
   * - 3
     - 3, 7
     - general twiddle W(q)
     - 5
     - 3

A -j is never stored. The next stage takes the flagged second operand c as
(c_im, -c_re) inside its add and subtract, because -j times the most negative
18-bit code needs 19 bits. The sums and differences fit in 19 bits with or
without the fold. Which operands are flagged follows from the position bits
k1 to k4 of the specification. Operands leave a stage in position order, so
``bcpr_fft_dif_ctrl`` counts the output beats next to the drain count, and
the bits of that count select the fold and the factors.

The W8 and W16 stages share one constant rotation (``bcpr_fft_rotate``
behind ``bcpr_fft_dif_rotate``). Its operand register turns the factors
m = 5 to 7 into m = 1 to 3 by an exact -j on the operand and swaps the parts
for m = 3. The next register holds the operand parts times C = 15,137 and
S = 6,270 (or K twice, or 2^14 and 0 where there is no factor), each as four
to six shifted terms, and the third holds the two sums. Every position of
the stage then rounds the same 35-bit product by 2^15.

The twiddle stage (``bcpr_fft_dif_twiddle``) reads W(q) and the sums the
product needs from its own copy of ``bcpr_twiddle_rom`` per lane. The index
q = n5 (k1 + 2 k2 + 4 k3 + 8 k4) 2^G is an accumulator that steps by
LANES k 2^G per beat and restarts at each half-span, so no address product
is formed. The table's output register meets the butterfly operand
register, and ``bcpr_cmul3`` (pre-add, full-width products, post-add) feeds
the rounding register. At LANES 4 a forward FFT therefore has 4 lanes x 2
twiddle stages x 3 = 24 real multipliers, and nothing else in it multiplies
two signals.

Wiener bank
-----------

The D table at LANES 4 is arranged in four row classes by offset modulo 4.
Because P is a multiple of 4 and stage 2 keeps the input's lane alignment,
the row of lane j is congruent to j - phi modulo 4 for a whole segment. Class
c holds rows c, c + 4, ..., c + 28 of both banks and reads the row of lane
(c + phi) mod 4 through a one-hot select over its own 16 rows. One rotation
per segment, taken from PHASE at the segment's first w beat, then steers the
four class outputs to the lanes. No lane selects among all 64 rows. A lane
whose row lies outside its class reads zero taps, and the bound checker
asserts that this never happens.

A D table read goes through the class selects of the shadow bank, which no
segment in flight reads while the table banks allow the access. The read
still waits for a cycle in which the datapath does not read that bank. The
OR of the shadow bank's class outputs then holds only the addressed row and
component, and a 40-way column select gives the word. Writes use their own
row and column selects. At LANES 1 there is one class and both banks share a
one-port RAM that is read by row on every symbol, with table accesses
waiting for a free cycle.

Per component and lane the bank makes 87 real multiplications a symbol: 80
for the 40 taps, four in the normalization and three in the final rotation.
The unit takes 24 cycles from w to z:

.. list-table::
   :header-rows: 1

   * - Stage from w
     - Step
   * - 1 to 3
     - input registers, class select and rotation, multiplier operands
   * - 4 to 10
     - tap products as carry-save pairs, one tree, split final add, v^
       rounded and clamped
   * - 11, 12
     - magnitudes, then g and the shifted a and b
   * - 13, 14
     - the squares, then R
   * - 15, 16
     - table index from R', then RSA and RSB
   * - 17, 18
     - y1 = RSA + RSB, then a y1 and b y1
   * - 19, 20
     - u rounded and clamped with the axis cases, then u_r - u_i and
       -u_r - u_i for the conjugate product
   * - 21 to 24
     - pre-add of y, three products, post-add, rounding and saturation

Latency
-------

The figures below are the unit latencies at LANES 4 as the unit testbenches
measure them. The forward FFT cores take 554 cycles from a block's last beat
to its last bin (2,090 at LANES 1), and the inverse core 558 cycles from its
last input to its last output (2,094 at LANES 1). The 558 cycles at LANES 4
are also proved (test plan, "Formal proofs").

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - last input beat to last fft_in beat (bcpr_seg_buf)
     - 2
   * - last fft_in beat to last bin (bcpr_int_fft)
     - 558
   * - last bin to spectrum slot complete (bcpr_fd_mimo)
     - at most 152
   * - slot complete to first theta written (bcpr_theta)
     - 567
   * - stage-2 start to first y beat (bcpr_theta)
     - 9
   * - y beat holding s to first w beat (bcpr_pilot), by P and N_d
     - 13 (16, 3) to 27 (32, 5)
   * - w to z (bcpr_wiener)
     - 24

The stage-2 start also waits for the y delay of the window's first pilots, so
the first output beat follows the last input beat by 1,335 to 1,369 cycles
in the top-level tests that check it, against the 1,600-cycle limit. A
spectrum read may start in the cycle of the previous read's last address, so
back-to-back slots are read at the admission interval and the latency does
not grow over a long stream.

Inverse FFT cores
-----------------

bcpr_theta runs its two inverse FFTs as two transforms of one shared core
(``bcpr_fft_inv`` of "Shared FFT cores" at W = 24 with ``TRANSFORMS`` 2).
They always move in lockstep, so they share the stage control, one delay
memory word per stage and the twiddle ROMs, and each keeps its own
butterflies and multipliers. Points enter in bit-reversed order and leave in
natural order.

The core is a chain of radix-2 decimation-in-time butterflies with single
delay feedback in radix-2^4 groups of 4, 4 and 3 stages at stages 0, 4 and
8, with a general twiddle before the second and the third group. At LANES 4
the half-spans 1 and 2 pair lanes within a beat (``bcpr_fft_dit_lanes``),
and the lanes run the half-spans 4 to 1,024 in lockstep. At LANES 1 all
eleven stages use delay feedback.

.. list-table::
   :header-rows: 1

   * - Unit
     - Stages
     - Factor of the second operand
     - Cycles
     - Real multipliers per lane and transform
   * - ``bcpr_fft_dit_lanes`` (LANES 4)
     - 0, 1
     - 1, and j on the odd operands of stage 1
     - 2
     - 0
   * - ``bcpr_fft_dit_stage``
     - 0 and 1 at LANES 1, 4, 5, 8, 9
     - 1, and j where bit G of the position is set in stages 1, 5 and 9
     - 2
     - 0
   * - ``bcpr_fft_dit_rotate``
     - 2, 6, 10 (W8) and 3, 7 (W16)
     - E(256 m) or E(128 m) by m
     - 5
     - 0
   * - ``bcpr_fft_inv_twiddle``
     - before 4 and 8
     - E(q) on every point
     - 5
     - 3

A j is folded into the butterfly. The stage forms a_re - c_im and
a_im + c_re for the sum and the reverse for the difference, so the most
negative code is never negated on its own and the 25-bit results are exact.

The W8 and W16 stages pass every input through the constant rotation of the
forward cores, in its conjugate form, which gives the exact product t for a
second operand and 2^14 a for a first one in three cycles. The low 14 bits
of 2^14 a are zero, so the butterfly adds only the bits from 14 up, and the
low bits of t give the sticky bit and the borrow of the difference. A delay
memory entry holds 27 bits per part, the first operand or a difference cut
to those bits and the sticky bit, and one rounding unit per part serves the
sums and the drained differences.

Each lane of the twiddle unit reads its own ``bcpr_twiddle_rom``. The index
q = n D 2,048 / 2^(G + k), with D the reversed k-bit digit of the group, is
kept in an accumulator that restarts at every run of 2^G points, so no
address product is formed. The ROM is read at -q, because E(q) = W(-q) holds
exactly for the rounded table, and its real part and sums go straight into
``bcpr_cmul3``. The product is rounded by 2^14 and saturated in the stage
after the post-add.

``bcpr_fft_dit_ctrl`` counts the beats of a group. A second operand takes its
first operand from the delay memory, its sum leaves at once and its
difference waits. The differences leave one per cycle from the cycle after
the group's last second operand, whatever the input does, so a block's last
point leaves 558 cycles after its last input at LANES 4 (the 511 beats of
the half-spans and 47 pipeline cycles) and 2,094 cycles at LANES 1.

At LANES 4 each transform has 24 real multipliers (4 lanes, 2 twiddles, 3
per product) and the two transforms 48, with no other product of two
signals.

Pipelining
----------

Every multiplier is registered at its inputs and outputs, and a pipeline
stage holds one multiply or one carry-propagate add (1.5 ns and 1.1 ns at the
slow corner against a 2.25 ns clock). Longer sums are carry-save trees that
end in one carry-propagate add, and a pre-add before a multiply has its own
stage.

MIMO product and linear phase
-----------------------------

Every complex product in bcpr_fd_mimo takes three real multiplications and
gives exactly the value of the four-multiplication form. For a C entry
(c_re, c_im) and a spectrum value F = (f_re, f_im) the MAC forms

- k1 = f_re (c_re + c_im), k2 = c_im (f_re + f_im), k3 = c_re (f_im - f_re)
- real part k1 - k2, imaginary part k1 + k3

and sums the four inputs of an output before one rounding. The C table holds
c_re, c_im and c_re + c_im in each 49-bit entry, so a row of 16 entries is 784
bits. At LANES 4 each of the eight 256-row RAMs of the table therefore takes
four 256 x 256 macros. The table port computes the sum from the APB word
when it writes the entry, and a read returns the two halves, so the APB reads
back exactly the word written.

Row 0 carries the real coefficients of bins 0 and 1,024. It is stored with
c1024 in the c_re slot, c0 in the c_im slot and a zero sum, and the table
port swaps the halves back on a read. For these bins the spectrum pre-adds
give -F(0) in place of f_re + f_im and F(1,024) in place of f_im - f_re, so
the same products yield c0 F(0) in the real part and c1024 F(1,024) in the
imaginary part.

The spectrum pre-adds sit in the MAC's input register stage and are shared by
the outputs of a lane. Synthesis ends every multiplier with a ripple-carry
add, and a 17 by 11 bit product with its operand fanout already takes most of
the cycle, so each spectrum operand is split into an unsigned 10-bit low part
and a signed high part. The 16 partial products of a component (and a
constant for the inverted terms of the real part) are reduced by a carry-save
tree, and ``bcpr_fd_round`` ends the sum in two cycles: the low half is added
with half an output step, then the high half is added, an odd quotient is
made even on a tie and the result is saturated.

The linear phase multiplies T_s by E(k m mod 2,048) in the form of
``bcpr_cmul3``, with T_re + T_im as the pre-add and the twiddle ROM's sum and
difference giving e_re + e_im and e_im - e_re. The ROM is read in quadrant 3,
where no value is negated, and the quadrant is folded in after its register.
Bin 0 reads E(0) = (16,384, 0). The negation of bin 1,024 for odd m is done
by the repack adders, so the linear phase has no special case. Each t operand
is split into 12-bit halves for the same reason as in the MAC.

.. list-table::
   :header-rows: 1

   * - Stage after the pair register
     - MAC
     - Linear phase
   * - 1
     - C row and F
     -
   * - 2
     - spectrum pre-adds
     -
   * - 3
     - partial products
     -
   * - 4
     - carry-save sum
     - index register
   * - 5
     - low add
     - ROM address
   * - 6
     - T
     - ROM read
   * - 7
     -
     - T pre-add, folded E
   * - 8
     -
     - partial products
   * - 9
     -
     - carry-save sum
   * - 10
     -
     - low add
   * - 11
     -
     - T'

Repacking takes stages 12 and 13, and the slot RAMs are written at stage 14.

At LANES 4 the unit performs 96 real multiplications per cycle for the MIMO
product (two bins, 16 complex products each) and 24 for the linear phase
(eight complex products), split into 192 and 48 partial products. The index
k m takes no multiplier.

Linear phase index
------------------

The pairing unit forms the index k m mod 2,048 of every bin by accumulation,
and each pair leaves it with the index of both its lanes. The bins of a
segment arrive in bit-reversed order, one beat for each key j of K bits (9 at
LANES 4, 11 at LANES 1), and an accumulator holds j m mod 2,048 for the next
beat. When the beat count steps over t trailing ones, the key rises by
3 x 2^(K-1-t) - 2^K, so the accumulator adds 3m shifted left by K - 1 - t and
subtracts the wrap m 2^K, which is zero at LANES 1. The first beat of a
segment has key 0 and index 0, and 3m and the wrap are registered from the
descriptor with that beat.

The partner of key j is 2^K - j, whose index is the wrap less that of j.
At LANES 1 the key 1,024 is paired with key 0 for the shared C row, and the
lower key's index is then 0. The index of the lower key and, at LANES 4, the
two bits of the wrap travel through the pair queue with the pair. At LANES 4
the second MIMO lane takes the bin 512 above its key, so its index adds the
wrap. The results are exact modulo 2,048 for every bin, and the bound checker
of bcpr_fd_mimo compares each lane's index with k m.

Stage-1 rotation
----------------

``bcpr_theta_sincos`` gives the cosine and sine five cycles after the angle:
angle register, table read, step times weight, interpolation and quadrant.
The generated sine table holds T[j] and the step T[j + 1] - T[j] in each
entry, so one read per value gives both ends of the interpolation.

``bcpr_theta_rot`` forms y = x exp(-j theta) four cycles after its sample,
which arrives with its cosine and sine:

- k1 = cos (x_re + x_im), k2 = x_re (cos + sin), k3 = x_im (cos - sin)
- y_re = rne((k1 - k3) / 2^12) and y_im = rne((k1 - k2) / 2^12), saturated
  to 12 bits

The three pre-adds share one stage, followed by the products, the post-adds
and the rounding. The shared ``bcpr_cmul3`` is not used here because a product
by the conjugate would need -(cos + sin) as an operand, a negated sum in the
pre-add stage, where this form needs plain sums. At LANES 4 the 32 samples of
a beat take 96 real multiplications per cycle.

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
each unit, the worst setup slack of its own run and of the paths from the
reset input, cells, registers, macros and multipliers, and for the linked
block the worst slack, the worst reset path, the failing endpoints and the
worst endpoints and paths between units. ``make synth`` fails on negative
slack in any run or on any failing endpoint of the linked block.

Parts synthesized apart meet at a quarter of the cycle. Each part is
synthesized against that boundary from its own constraint file in ``syn/bcpr/``
(``bcpr_wiener.sdc``, ``bcpr_wiener_mac.sdc``, ``bcpr_wiener_dtable.sdc``):
the driving cell and arrival of the inputs that come from the other parts'
registers, and the load and required time of the outputs that go to them.
Each part therefore carries its own buffer trees, for example the tree
behind each tap block's estimate pins. The units and parts of the LANES 4
block are also synthesized with a fan-out limit of 16
(``syn/bcpr/bcpr_link.sdc``), because the block is timed on their netlists as
written and no placement follows to build the trees of wide nets. The
LANES 1 netlists for layout are built without that limit.

Multipliers are counted as the products of two signals that remain in the
word-level design after optimization. Products by constants, which become
sums, are left out, and so are products that the RTL writes out as rows of
partial products into a carry-save tree (the Wiener taps), which synthesis
reads as adders.

The block constraints (``syn/bcpr/bcpr.sdc``) give every data port 40 percent of
the cycle outside the block, the reset input 20 percent, and every input and
output at least 20 ps of hold margin. Port delays are given against a virtual
clock of the same period, which the router gives the arrival of the block's
own tree.

Synthesis builds the reset's buffer tree as it builds every other (the trees
to register and macro pins, register copies at a fan-out of 16 and the
fan-out limit of the LANES 4 block), so the reset input is timed against its
budget in every synthesis run but those for the layout. The LANES 1 netlists
that go to the layout also read ``syn/bcpr/bcpr_layout.sdc``, the one timing
exception, which makes the reset input a false path. The router rebuilds its
tree after placement and times it with the block constraints alone.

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

Each routed netlist is checked for equivalence with the RTL of its unit, and
the README says which units are proved. One top-level test runs on the
synthesized LANES 1 netlist of the whole block, with every register starting
unknown, and a bound checker
(``pnr/gate_sim/bcpr_gate_checker.sv``) requires every control output to be
known from the second clock of reset on.

The measured figures are in the README, section "Measured results".

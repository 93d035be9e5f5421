bceq design notes
=================

The block is a chain of eight units that move one beat a cycle with valid
tags. Admission is the only point that waits. Past it nothing stalls, so a
segment that has been admitted is never held up or torn by the sink, and
the adaptation loop always sees a window's beats back to back.

::

   s_axis -> in -> fft (X, Y) --bins, bit-reversed--> cd --> ifft (X, Y) --span, natural--> mimo --> out -> m_axis
                                                                                             ^  |
                                                                                     taps    |  v y, x
                                                                                           adapt
                              regs: APB, modes, banks, CD table port, taps, rings, status, irq

A segment is 2,048 samples per polarization, 1,024 / LANES beats. Inside the
block every bundle carries its segment's descriptor (sequence number, bank
tag, committed modes, window, LOAD_TAPS, ABORTED, ILLEGAL), and every unit
takes its modes from it.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``bceq_in``
     - framing by SOS, registered ``s_axis_tready``, admission against the
       output credits, the descriptor and the legality check, padding of
       cut segments with the held start beat, orphans
   * - ``bceq_fft``
     - the input placed as 2^9 x, two shared forward cores at 2 x LANES
       lanes, a two-entry descriptor queue
   * - ``bceq_cd``
     - the CD table in two banks of 2 x LANES lane RAMs each, the product by
       a shared three-multiplication multiplier, rounding and saturation
   * - ``bceq_ifft``
     - the shared inverse core with two transforms in lockstep, the rounding
       to 12 bits, the overlap-save discard to the window's span
   * - ``bceq_mimo``
     - realignment of the span to the window, the 2x2 butterfly filter of
       11 taps, output rounding and saturation, the pass-through
   * - ``bceq_adapt``
     - the tap state, errors and ring selection, the block gradient, the
       delayed update, tap load, snapshot and error power
   * - ``bceq_out``
     - the output FIFO of 4,096 / LANES beats on the shared paired-row FIFO,
       credits, the skid buffer to ``m_axis``
   * - ``bceq_regs``
     - the APB slave, staged, pending and committed modes, both banks of the
       ring registers, the CD table port, tap access, counters, events, irq

Admission and credits
---------------------

The output FIFO holds four maximal windows. A window holds its credits from
admission to its last output beat, about 600 + (s + W) / 4 cycles at
LANES 4, so up to four windows are outstanding when segments arrive back to
back. Admission takes W / LANES credits and each beat returns one as it
leaves ``m_axis``. Because ``s_axis_tready`` is decided a cycle ahead, the
credit check uses the longer of the window that the next admission would
take and the staged window, which a commit in that cycle could still make
the next one. The only cost is a wait between segments while a longer
window is staged and not committed.

The descriptor is loaded in the cycle after admission, with the legality
check against the guard of the bank the segment is tagged with. ABORTED is
set by the first padding beat and is final on the segment's last beat,
where ``bceq_fft`` takes the descriptor into its queue.

Forward transforms, CD product and span
---------------------------------------

The shared cores are described in "Shared FFT cores". Each block leaves a
core gap-free once its last beat is in (forward: 43 cycles from the last
input beat to the first bin, 298 to the last at eight lanes), so the CD
product and the inverse cores also see whole blocks without gaps. Each core
holds at most two blocks, so two descriptor entries cover it.

The CD table has two banks. A bank is 2 x LANES RAMs of 2,048 / (2 x LANES)
words of 32 bits, one per lane, laid out in the forward core's output order,
so that one read a cycle gives every lane its coefficient and an APB write
touches one RAM only (the macros have no write mask). The register unit
counts the segments of each bank from admission to ``seg_done``, the pulse
that loads ERROR_POWER after the segment's last table read. It refuses an
access to the shadow bank while a swap is pending or the bank's count is not
zero, so an APB access never meets a datapath read of the same bank. The
product uses one coefficient for X and Y, and a bypassed segment uses
(16,384, 0) through the same multipliers.

``bceq_ifft`` rounds the inverse output to 12 bits and passes only the beats
that hold samples of the window's span, from beat floor((2s - 5) / (2
LANES)) to beat floor((2(s + W - 1) + 5) / (2 LANES)).

Equalizer and loop timing
-------------------------

``bceq_mimo`` keeps the last beats of the span in a register window and
forms LANES output symbols per polarization a cycle from the filter taps
f = floor(T / 2^8), with 4 x 11 x LANES complex products of three
multiplications each and carry-save sums. It hands the outputs and the input
samples of every beat to ``bceq_adapt``.

The specification fixes the loop delay at D = 24 beats: beat b of a window
uses the updates of beats up to b - 24. The loop from the edge where the
filter takes its taps for beat b to the edge where beat b's update lands in
the tap state must therefore be exactly 23 edges. The logic takes 19 stages
at LANES 4 (6 filter, 6 error, 3 gradient products, 2 lane sum, 1 rounding
shift, 1 tap write) and 17 at LANES 1, where there is no lane sum. Registers
at the input of ``bceq_adapt`` make up the rest, and their number is derived
from the stage counts, so the delay stays exact at both LANES. Updates of the
last 24 beats of a window and of segments that do not adapt are never
applied, so every kept update of a window lands before its last beat takes
its taps, and the next window's first beat is right even when spans follow
each other without an idle cycle (s = 3, W = 1,016).

A tap load is written in the edge after a span opens, at least two beats
before the window's first beat. A snapshot is copied in the edge after the
window's last beat takes its taps, before any load of the next segment. A
snapshot, a load and a window end in the same cycle are reported to the
register unit one per cycle in that order.

The unit testbench of the two units holds them to these latencies, counted
from a beat's cycle on ``eq_in``:

.. list-table::
   :header-rows: 1

   * - Event
     - Cycles after
     - Counted from
   * - output beat to ``bceq_out``
     - 9
     - that beat
   * - ``load_done``
     - 4
     - the span's first beat
   * - ``snap_done``
     - 5
     - the span's last beat
   * - ``seg_done``
     - 25 at LANES 4, 27 at LANES 1
     - the span's last beat
   * - ``tap_saturated``
     - 27
     - the saturating beat

With EQ_EN clear the filter runs on a fixed centre spike, which gives
exactly sat_10(x) of the centre sample, and the tap state is not touched.

Multipliers
-----------

General multipliers per cycle at LANES 4 (products of two varying operands,
each counted once; the constant rotations inside the FFT groups are shifts
and adds):

.. list-table::
   :header-rows: 1

   * - Unit
     - Per cycle
     - Per symbol time
   * - ``bceq_fft``: two cores, 2 twiddle positions x 8 lanes x 3
     - 96
     - 24
   * - ``bceq_cd``: 16 bins x 3
     - 48
     - 12
   * - ``bceq_ifft``: two transforms x 8 lanes x 2 positions x 3
     - 96
     - 24
   * - ``bceq_mimo``: 8 symbols x 22 complex taps x 3
     - 528
     - 132
   * - ``bceq_adapt``: gradient 44 taps x 4 lanes x 3, error squares and
       products, error power squares
     - 576
     - 144
   * - block
     - 1,344
     - 336

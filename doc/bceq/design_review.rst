Design review
=============

We reviewed the plan of the block before design work against the
requirements alone, working concrete cases through it and keeping the faults
that a case could show. Five faults were shown, and the plan was fixed before
any RTL was written. The float64 study of the model, run before the
adaptation RTL as the plan asks, showed a sixth, which no change of widths
or steps removes. Each row gives the failing case, its severity, the
change we made, and the test or run that covers it. Test names are those of
``make test BLOCK=bceq``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Default window (W 888), segments back to back at LANES 4. A window
       holds its output credits from admission (cycle A) to its last output
       beat (about A + 837), 3.3 admission intervals. With room for two
       maximal windows the third segment waits until A + 769, so admission
       settles at one segment every 385 cycles or so (425 at W 1,016)
       against 256.
     - high
     - The output FIFO holds four maximal windows (4,096 symbol times).
     - back_to_back, back_to_back_max (256 cycles for every admission
       interval, sink ready)
   * - 2
     - Admission runs 600 to 830 cycles ahead of the equalizer. Taps staged
       at the admission of segment k + 3 would be loaded while k is still
       adapting, and k, k + 1 and k + 2 would then adapt them. The ring
       table was neither banked nor in the descriptor, so a ring commit
       changed the decisions of three segments in flight. A snapshot of 44
       complex taps read over APB tears at every segment end.
     - high
     - A LOAD_TAPS flag in the descriptor, set by the admission after a load
       request, and the staged set refused for writes until the load is
       made before that segment's first beat. The ring table, ring count
       and CMA radius banked with the CD table under the segment's bank tag.
       A snapshot taken on request at the next window end and held until the
       next request.
     - load_in_flight (a tap load and a ring commit with three segments in
       flight, bit for bit), staged_write_pending, snapshot_slow
   * - 3
     - The loop delay D is about 15 cycles, and the idle gap at the
       equalizer is 256 - (2W + 10) / 8 cycles, 6 at G 24, s 15, W 992.
       With no input gap the last 9 cycles of gradients of segment k land on
       the first taps of k + 1, and with a 20-cycle input gap they land
       before it. The same input gives two outputs, and "taps unchanged" for
       all-zero, illegal, aborted and frozen segments breaks back to back.
     - high
     - Updates are counted in beats of the window, D = 24 beats at both
       LANES, and an update that would land after its own window's last
       beat is dropped, so a segment's result depends on the segments
       alone.
     - gaps_same (the same segments with and without input gaps give the
       same output and taps), back_to_back_max, after_adapting (an illegal,
       an aborted and an all-zero segment right after adapting ones)
   * - 4
     - A slice's segments are 0.71 us of channel time apart, so at
       100 krad/s each segment starts with 0.071 rad of rotation (-23 dB
       crosstalk, 2.6 dB loss on the first symbols at 22 dB). Meeting 0.5 dB
       on average needs a loop time constant near 150 symbols, past the
       stable limit of a loop delayed by 60 symbols.
     - medium
     - The tracking target is 50 krad/s (0.036 rad between segments,
       -29 dB), shown by the float64 model before the adaptation RTL.
     - the float64 study of the model; tracking_12, tracking_16,
       tracking_22
   * - 5
     - The layout builds use the FFT cores at one lane (CPR slice) and two
       lanes (this block), which unit tests at 4 and 8 lanes do not run.
     - low
     - The shared FFT unit tests run at 1, 2, 4 and 8 lanes.
     - the shared FFT unit tests at each lane count
   * - 6
     - PS-64QAM at 4 bit/2D has E|a|^4 / (E|a|^2)^2 = 1.997, practically the
       Gaussian value 2, so the CMA cost does not change when the
       polarization rotates and CMA gives no pull towards separating X and
       Y. RDE pulls only through its ring decisions. From a random
       polarization state (start crosstalk 0.26 to 0.68) no run of the
       float64 model separated the polarizations in 40 segments at 16 or
       22 dB, and at 12 dB the loop loses lock while tracking 50 krad/s.
     - high
     - None in the block. Firmware folds the root-raised-cosine matched
       filter into the CD table, which makes the loop converge from a start
       crosstalk of up to 0.1 by segment 17 and track at 16 and 22 dB. The
       convergence target from any polarization state and the tracking
       target at 12 dB are listed as missed. A data-aided error on known
       symbols, or a tap load from a Jones estimate, would remove the fault.
     - the model study; convergence_random, tracking_12

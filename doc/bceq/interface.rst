bceq interface specification
============================

bceq compensates chromatic dispersion in the frequency domain and separates
the two polarizations of one subcarrier with an adaptive 2x2 MIMO butterfly
equalizer. The DSP feeds it overlapping segments round-robin, as it feeds the
CPR slices. Each segment is one overlap-save block of 2,048 samples per
polarization at two samples per symbol. The slice filters the segment by the
CD table in the frequency domain, discards the wrapped ends and equalizes the
programmed window of symbols down to one sample per symbol. The equalizer
taps stay in the slice from one segment to the next, so a slice adapts over
the segments it is given. This document is what the testbench and the
reference model are written from. Where a behaviour is not stated here, it is
not guaranteed.

Clock, reset and parameters
---------------------------

The slice has one clock, ``clk`` (444.4 MHz, 2.25 ns), and one synchronous
active-low reset, ``rst_n``, sampled on the rising edge. There is no other
clock or reset domain, so a reset always applies to the whole slice.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``LANES``
     - 1, 4
     - Symbol times per beat. The synthesis build uses 4, the layout build 1.

A cycle is the clock period that ends with a rising edge, and a signal's
value in a cycle is the one sampled at that edge. A reset cycle is one in
which ``rst_n`` is sampled low, and the first cycle after reset is the first
one in which it is sampled high again.

``s_axis_tready``, ``m_axis_tvalid`` and ``s_apb_pready`` are driven from
registers that reset clears, and no input port reaches an output port through
logic. In the first reset cycle these three may still show their values from
before the reset, but no transfer takes place in a reset cycle whatever the
ports show. They are low in every later reset cycle and in the first cycle
after reset.

Reset clears all control state. Every segment in flight is dropped, a held
start beat is dropped, the staged, pending and committed modes return to
their reset values, the events, counters and interrupt enables are cleared,
the active bank returns to 0 with BANK_VALID clear, a pending tap load and a
pending snapshot are cancelled, SNAPSHOT_VALID clears and the tap state
returns to the centre spike (see Taps). The CD table, the ring tables, the
guard, ring count and CMA radius registers of both banks, the staged tap set
and the snapshot storage keep their contents.

After reset the ports come up as follows:

- An APB setup phase may be presented in the first cycle after reset. A
  register access then completes in the second cycle without wait states.
- ``s_axis_tready`` rises in the second cycle after reset, so a beat offered
  in the first cycle after reset is accepted in the second. A start beat
  accepted there is admitted in the third cycle, and a beat without SOS is
  discarded as an orphan.
- ``m_axis_tvalid`` stays low until a window of a segment admitted after the
  reset reaches the output.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axis_tvalid``
     - in
     - 1
     - input beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - input beat accepted when both are high
   * - ``s_axis_tdata``
     - in
     - 64 x LANES
     - 2 x LANES samples of X, then of Y, 8-bit I and Q
   * - ``s_axis_tuser``
     - in
     - 1
     - SOS, segment start
   * - ``m_axis_tvalid``
     - out
     - 1
     - output beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - output beat taken when both are high
   * - ``m_axis_tdata``
     - out
     - 40 x LANES
     - LANES symbols of X, then of Y, 10-bit I and Q
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a window
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 16
     - byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - write strobes
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pready``
     - out
     - 1
     - access completes
   * - ``s_apb_pslverr``
     - out
     - 1
     - access refused, valid with PREADY
   * - ``irq``
     - out
     - 1
     - level interrupt, registered

Sample format and beat layout
-----------------------------

An input beat holds 2 x LANES consecutive samples of polarization X followed
by the same sample times of polarization Y. Sample j of a beat (j = 0 to
4 x LANES - 1) occupies bits [16j + 15 : 16j], with I in the low byte and Q
in the high byte. Samples j = 0 to 2 x LANES - 1 are X in time order and the
rest are Y in time order. Input samples are 8-bit two's complement integers.

An output beat holds LANES consecutive window symbols of X followed by the
same symbols of Y. Symbol j of a beat (j = 0 to 2 x LANES - 1) occupies bits
[20j + 19 : 20j], with I in [20j + 9 : 20j] and Q in [20j + 19 : 20j + 10].
Output samples are 10-bit two's complement integers.

Input framing and admission
---------------------------

A segment is 2,048 samples per polarization, 1,024 / LANES beats (256 at
LANES 4). The beat with SOS set is its first beat. A segment can be admitted
when the output FIFO has credits for its whole window (see Flow control and
targets).

``s_axis_tready`` is decided one cycle ahead from the slice's own state. It
never depends on the beat offered in the same cycle, so the source can see it
low on any beat and must hold the beat as AXI4-Stream requires.

- While a segment is open, ``s_axis_tready`` is high, except while a cut
  segment is padded (below).
- While no segment is open, ``s_axis_tready`` is high only when a segment can
  be admitted. A start beat accepted then is admitted in the next cycle.
  Because the decision is made a cycle ahead, it asks for the credits of the
  longer of the window that the next admission would take and the staged
  window, which a commit could still make the next one.
- The cycle after a segment's last beat can accept the next start beat, so
  segments can follow each other without a gap, one every 1,024 / LANES
  cycles.

Admission takes the modes that were last committed (see Modes and commit),
the bank tag and the tap load request. These stay with the segment to the end
of the pipeline. Admission gives every segment a sequence number, counted
from 0 after reset.

Errors at the input:

- A beat with SOS set while a segment is open and incomplete ends that
  segment early. The start beat is accepted and held inside the slice. The
  slice pads the remaining beats of the cut segment with zero samples, one
  beat per cycle from the next cycle, marks the segment aborted and sets
  SEGMENT_ABORTED. The held beat leaves the hold in the first cycle after the
  last padding beat in which a segment can be admitted. It is admitted in the
  next cycle, with the modes committed at that cycle, and starts the new
  segment as usual. ``s_axis_tready`` is low from the cycle after the cut
  through the cycle in which the held beat leaves the hold.
- A beat without SOS while no segment is open is an orphan. It is accepted
  and discarded, ORPHANS counts it and FRAME_ORPHAN is set. Because
  ``s_axis_tready`` is high between segments only when a segment can be
  admitted, an orphan offered while none can be admitted waits with
  ``s_axis_tready`` low, like a start beat would.

Segment processing
------------------

Each admitted segment produces exactly W output symbols, the window symbols
s to s + W - 1, LANES per beat, in order. ``m_axis_tlast`` is set on the
last beat of each window. Windows leave in the order their segments were
admitted. Input symbol time k of a segment is samples 2k and 2k + 1 of each
polarization.

A segment is said to adapt when, at its admission, EQ_EN was committed,
FREEZE was not, BANK_VALID was set and the window was legal, and the segment
was not aborted. The CD stage of a segment is applied when CD_EN was
committed and BANK_VALID was set at its admission. Every segment is filtered
and equalized in the same way whether it adapts or not.

Window legality
---------------

Output symbol n of the window (n = 0 to W - 1) is formed from samples
2(s + n) - 5 to 2(s + n) + 5 of the CD-filtered segment. The CD table of a
bank is valid on the samples G to 2,047 - G, where the guard G is written
with the table. The window of a segment is legal when every sample that it
uses lies in that region:

- 2s - 5 >= G, and
- 2(s + W - 1) + 5 <= 2,047 - G,

with G the guard of the bank the segment is tagged with. The check is made at
admission. An illegal window is still delivered, W symbols equalized with the
taps as they are, and the segment does not adapt. WINDOW_ILLEGAL is set.

A window is possible when W is in 4 to 1,024 in steps of LANES, s >= 3 and
2(s + W - 1) + 5 <= 2,047, that is, when it is legal for G = 0. The longest
possible window is therefore 1,016 symbols at LANES 4 and 1,019 at LANES 1. A commit of
an impossible window is refused (see Modes and commit). The reset window
s = 68, W = 888 is legal for every G up to 128.

Arithmetic
----------

Every step below is integer arithmetic on two's complement values, exact
unless a rounding or saturation is stated. Two operations are used:

- rne(v / 2^k): v divided by 2^k and rounded to the nearest integer, ties to
  even (convergent rounding). For k = 0 it is v.
- sat_w(v): v clamped to [-2^(w-1), 2^(w-1) - 1].

floor(v / 2^k) is the arithmetic right shift. A complex product (a + jb)(c +
jd) is (ac - bd) + j(ad + bc), computed exactly before any rounding; products
in any other arrangement must give the same exact value. A rounding or
saturation of a complex value acts on each component.

Forward FFTs
~~~~~~~~~~~~

For each polarization p the 2,048 input samples x_p[k] = (I, Q) form the
complex sequence u_p[k] = 2^9 x_p[k], with 18-bit I and Q. Each u_p is
transformed by the shared forward core of "Shared FFT cores", section
"Arithmetic", with W = 18. Element q of its result holds bin bitrev_11(q),
and the result approximates DFT(u_p) / 2,048. Call it Z_p[k] for bin k.

CD product
~~~~~~~~~~

For bin k with coefficient H[k] = (H_r, H_i):

- V_p[k] = sat_24(rne(Z_p[k] H[k] / 2^6))

H[k] is the entry of bin k in the CD table of the segment's bank when the CD
stage is applied, and (16,384, 0) otherwise, so that a bypassed stage gives
V_p[k] = 2^8 Z_p[k]. Bin k is frequency k / 2,048 of the sample rate for k
below 1,024 and (k - 2,048) / 2,048 from 1,024 on.

Inverse FFTs and equalizer input
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each V_p, in the bit-reversed order in which the forward core delivers it,
is transformed by the shared inverse core of "Shared FFT cores", section
"Arithmetic", with W = 24. Its result a_p[n] is in natural order and
approximates the inverse DFT of V_p with a 1 / 2,048 scale. The equalizer
input is

- x_p[n] = sat_12(rne(a_p[n] / 2^4)), n = 0 to 2,047.

With the CD stage bypassed x_p[n] is close to 4 times the input sample for
broadband input. A narrowband input saturates the CD product: a tone or a
constant above an amplitude of 64 drives its bin past the 24-bit range, so a
constant segment of -128 gives x_p[n] = -256, with the stage applied or
bypassed. Only the samples that
the window uses, 2s - 5 to 2(s + W - 1) + 5, reach the equalizer.

Equalizer
~~~~~~~~~

The four filters h_pq (output polarization p, input polarization q, with
X = 0 and Y = 1) each have TAPS = 11 complex taps h_pq[i], i = 0 to 10.
The tap state T_pq[i] holds 24-bit I and Q with 1.0 = 2^22. The filter uses
the 16-bit taps

- f_pq[i] = floor(T_pq[i] / 2^8), per component (1.0 = 2^14).

For window symbol n and output polarization p:

- acc_p[n] = sum over q = 0, 1 and i = 0 to 10 of f_pq[i] x_q[2(s + n) + 5
  - i], exact
- y_p[n] = sat_10(rne(acc_p[n] / 2^14))

y_p[n] is the output sample. With the equalizer disabled (EQ_EN clear) the
output is y_p[n] = sat_10(x_p[2(s + n)]) and the tap state is neither used
nor changed, except by a tap load.

The window's symbols are taken in beats of LANES symbols. Beat b of the
window (b = 0 to W / LANES - 1) holds the symbols n = b LANES to b LANES +
LANES - 1, and every symbol of a beat is formed with the same taps, those of
the tap state as it stands for that beat (see Adaptation).

Error
~~~~~

For every output symbol, whether or not the segment adapts:

- E = |y|^2 = y_r^2 + y_i^2, unsigned, up to 2^19
- d = R2 - E, where R2 is the CMA radius squared of the segment's bank in
  CMA mode (RDE clear), and in RDE mode the radius squared R2[j] of ring j,
  the lowest j below the ring count with E < TH[j], or the last ring
  (ring count - 1) if there is none
- e = sat_14(rne(y d / 2^13)), per component of the exact product of the
  complex y and the integer d

Radii squared R2 and thresholds TH are 20-bit unsigned values from the ring
tables (see Table banks), in units of y^2. A ring count of 0 acts as 1.

Adaptation
~~~~~~~~~~

The gradient of beat b of a window, for each filter h_pq and tap i, is

- g_pq[i](b) = sum over the LANES symbols n of beat b of e_p[n]
  conj(x_q[2(s + n) + 5 - i]), exact

and its update is

- u_pq[i](b) = rne(g_pq[i](b) / 2^k), with k the step of the segment's mode
  (STEP_CMA in CMA mode, STEP_RDE in RDE mode), 0 to 31.

The loop delay is D = 24 beats at both LANES. The tap state used by beat b
of a window is the state at the start of the window plus the updates of the
beats b' <= b - D of the same window, each added in the order of b' as

- T = sat_24(T + u(b')), per component, for every filter and tap.

An update of a beat b' with b' + D > W / LANES - 1 would land after the
window's last beat and is dropped, so the last D beats of every window do
not adapt. The state after the last beat of the window, with every update
that was not dropped, is the state at the start of the next segment's
window. A segment that does not adapt applies no update, so its windows end
with the state they started with. Output and taps therefore depend only on
the segments, their modes and their order, never on gaps or stalls.

TAP_SATURATED is set when any component of any update addition saturates.

Error power
~~~~~~~~~~~

For every segment, P = sum over its W symbols and both polarizations of
e_r^2 + e_i^2, and EPOW = min(floor(P / 2^8), 2^32 - 1). ERROR_POWER takes
the EPOW of each segment in windows' order, and ERROR_POWER_HIGH is set in
the same cycle when EPOW > EPOW_THRESHOLD. This happens inside the block
after the window's last error is formed, which is at most 24 cycles after
the window's last beat has left ``m_axis``; firmware and the testbench
allow that much before they read it.

Taps
----

After reset the tap state is the centre spike: T_XX[5] = T_YY[5] = (2^22, 0)
and every other tap is zero. The state is kept from segment to segment and
changes only by adaptation, a tap load or a reset.

Tap words hold one component of one tap, sign-extended to 32 bits, at word
index 22 f + 2 i + c, where f = 2p + q is the filter (0 h_XX, 1 h_XY, 2 h_YX,
3 h_YY), i the tap and c = 0 for I and 1 for Q. There are 88 tap words. Bits
31:24 of a written word are ignored and read back as the sign extension.

Tap load
~~~~~~~~

Firmware writes the staged tap set (STAGED, read and write) and requests a
load by writing TAP_CTRL with LOAD set. LOAD_PENDING is set from that write.
The next segment admitted after the write carries the load. It replaces the
whole tap state by the staged set before its first beat is equalized, and
its window then runs from the loaded state as from any other. A segment with
the load replaces the state whether it adapts or not. When the load has been
made LOAD_PENDING clears, LOAD_DONE is set and LOAD_SEGMENT takes the
sequence number of the segment that carried it. A write of TAP_CTRL in the
same cycle as an admission is carried by the following admission.

While LOAD_PENDING is set, a write to STAGED and a further LOAD request end
with PSLVERR and change nothing. Reads of STAGED are always allowed.

Snapshot
~~~~~~~~

Firmware requests a snapshot by writing TAP_CTRL with SNAPSHOT set.
SNAPSHOT_PENDING is set and SNAPSHOT_VALID cleared from that write. At the
end of the first window that passes the equalizer after the write (its last
beat equalized in a later cycle than the write), the tap state after that
window, as carried to the next segment, is copied into the snapshot storage.
SNAPSHOT_PENDING then clears, SNAPSHOT_VALID and SNAPSHOT_DONE are set and
SNAPSHOT_SEGMENT takes the sequence number of that segment. The window end
lies inside the block, a few cycles after the window's last span sample
enters the equalizer, so a request made near a window end may take that
window or the next one, and SNAPSHOT_SEGMENT tells which. The copy is held
until the next request, so firmware can read SNAPSHOT (read only) at any
pace. A read of SNAPSHOT while SNAPSHOT_VALID is clear ends with PSLVERR. A
SNAPSHOT request while SNAPSHOT_PENDING is set ends with PSLVERR and changes
nothing.

Registers
---------

The APB data bus is 32 bits and every register and table word is 32 bits at
a 4-byte aligned address. Registers answer without wait states. Accesses to
the CD table insert wait states, at most 4 for any access. Every access is
decided in its setup cycle, the cycle with PSEL high and PENABLE low. Whether
it ends with PSLVERR, the value a register read returns and the effect of a
register write are those of that cycle. Where this specification speaks of
the cycle of a write, it means that setup cycle.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4245_0100
     - identification
   * - 0x004
     - CTRL
     - RW
     - 0
     - staged modes: [0] CD_EN, [1] EQ_EN, [2] RDE, [3] FREEZE, [8:4]
       STEP_CMA, [13:9] STEP_RDE
   * - 0x008
     - WINDOW
     - RW
     - 0x0378_0044
     - staged window: [9:0] START s, [26:16] LEN W
   * - 0x00C
     - COMMIT
     - WO
     - 0
     - [0] REQUEST, [1] SWAP
   * - 0x010
     - STATUS
     - RO
     - 0
     - [0] COMMIT_PENDING, [1] ACTIVE_BANK, [2] BANK_VALID, [3]
       LOAD_PENDING, [4] SNAPSHOT_PENDING, [5] SNAPSHOT_VALID, [6]
       SHADOW_BUSY, [7] SWAP_PENDING
   * - 0x014
     - EVENTS
     - RW1C
     - 0
     - sticky events, one bit each (below)
   * - 0x018
     - IRQ_EN
     - RW
     - 0
     - interrupt enable per event bit
   * - 0x01C
     - TAP_CTRL
     - WO
     - 0
     - [0] LOAD, [1] SNAPSHOT
   * - 0x020
     - ERROR_POWER
     - RO
     - 0
     - EPOW of the last segment (see Error power)
   * - 0x024
     - EPOW_THRESHOLD
     - RW
     - 0xFFFF_FFFF
     - ERROR_POWER_HIGH threshold
   * - 0x028
     - SEG_IN
     - RO
     - 0
     - segments admitted. SEG_IN counts an admission from the second cycle
       after it, one cycle after ACTIVE_CTRL, ACTIVE_WINDOW, COMMIT_PENDING
       and SWAP_PENDING change.
   * - 0x02C
     - SEG_OUT
     - RO
     - 0
     - windows whose last beat left m_axis
   * - 0x030
     - ORPHANS
     - RO
     - 0
     - orphan beats discarded. ORPHANS counts an orphan one cycle after
       FRAME_ORPHAN is set.
   * - 0x034
     - SNAPSHOT_SEGMENT
     - RO
     - 0
     - sequence number of the snapshot's segment, [7:0]
   * - 0x038
     - LOAD_SEGMENT
     - RO
     - 0
     - sequence number of the segment that carried the last load, [7:0]
   * - 0x03C
     - ACTIVE_CTRL
     - RO
     - 0
     - committed CTRL
   * - 0x040
     - ACTIVE_WINDOW
     - RO
     - 0x0378_0044
     - committed WINDOW
   * - 0x044
     - GUARD
     - RW
     - kept
     - guard G of the shadow bank, [9:0]
   * - 0x048
     - RING_COUNT
     - RW
     - kept
     - ring count of the shadow bank, [4:0], 0 to 16
   * - 0x04C
     - CMA_RADIUS
     - RW
     - kept
     - CMA radius squared of the shadow bank, [19:0]
   * - 0x050
     - ACTIVE_GUARD
     - RO
     - kept
     - guard G of the active bank
   * - 0x100 to 0x17C
     - RING
     - RW
     - kept
     - ring table of the shadow bank, word 2j = R2[j], word 2j + 1 =
       TH[j], j = 0 to 15, [19:0]
   * - 0x400 to 0x55C
     - STAGED
     - RW
     - kept
     - staged tap set, 88 tap words
   * - 0x800 to 0x95C
     - SNAPSHOT
     - RO
     - kept
     - tap snapshot, 88 tap words
   * - 0x2000 to 0x3FFC
     - CD
     - RW
     - kept
     - CD table of the shadow bank, word k = bin k: [15:0] H_r, [31:16]
       H_i, 1.0 = 16,384

Counters are 32 bits and wrap. Reads of COMMIT and TAP_CTRL return zero. Sequence numbers are the admission count
modulo 256. Fields not listed read as zero and ignore writes, except that a
RING_COUNT above 16 is refused (see APB errors). "Kept" means that reset
does not change the value. GUARD, RING_COUNT, CMA_RADIUS, RING and CD are
the shadow bank's and read back what was last written to that bank.

Event bits of EVENTS and IRQ_EN:

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
     - Set when
   * - 0
     - SEGMENT_ABORTED
     - a segment is cut short
   * - 1
     - FRAME_ORPHAN
     - an orphan beat is discarded
   * - 2
     - WINDOW_ILLEGAL
     - a segment with an illegal window is admitted
   * - 3
     - TAP_SATURATED
     - a tap update saturates
   * - 4
     - ERROR_POWER_HIGH
     - a window's EPOW exceeds EPOW_THRESHOLD
   * - 5
     - SNAPSHOT_DONE
     - a snapshot is taken
   * - 6
     - LOAD_DONE
     - a tap load is made
   * - 7
     - BANK_INVALID
     - a segment is admitted while BANK_VALID is clear

Writing 1 to an EVENTS bit clears it. An event that occurs in the cycle of
the clearing write stays set. ``irq`` is a register that takes, at the end of
each cycle, whether any bit of EVENTS AND IRQ_EN is set with that cycle's
updates applied. An event set in cycle C therefore raises ``irq`` in C + 1,
and an IRQ_EN or EVENTS write with setup cycle S changes ``irq`` in S + 1.

Modes and commit
----------------

CTRL and WINDOW are staged registers. Writing them changes nothing in the
datapath. A write of COMMIT with REQUEST set asks for the staged values to be
applied:

- The request ends with PSLVERR and changes nothing when the staged window
  is impossible (see Window legality) or when a request is already pending
  (COMMIT_PENDING set).
- Otherwise the staged CTRL and WINDOW are copied into a pending set at that
  write, COMMIT_PENDING is set, and SWAP_PENDING is set if SWAP was set.
  Later staged writes do not change the pending set.
- The next admission applies the pending set, and swaps the banks if
  SWAP_PENDING is set. That segment is the first to use them. Both pending
  bits clear in the same cycle. A commit write in the same cycle as an
  admission is applied at the following admission.

A COMMIT write with REQUEST clear does nothing. After reset the committed
modes are the reset values of CTRL and WINDOW.

Table banks
-----------

The CD table with its guard G, and the ring table with its ring count and
CMA radius, form a bank, and there are two banks. The datapath reads the bank
given by each segment's tag, taken at its admission, wherever it reads a
table: the CD product, the legality check and the error. The APB reaches only
the other (shadow) bank. ACTIVE_BANK shows the active bank. After reset bank
0 is active and BANK_VALID is clear. BANK_VALID is set by the first bank swap
applied after reset. Segments admitted while it is clear run with the CD
stage bypassed, do not adapt and set BANK_INVALID. Firmware therefore loads
the shadow bank and commits a swap after every reset.

SHADOW_BUSY is set while segments tagged with the shadow bank may still read
it. It clears in the cycle in which ERROR_POWER takes the EPOW of the last
segment tagged with the shadow bank. Any access to the shadow bank (GUARD,
RING_COUNT, CMA_RADIUS, RING or CD, read or write) while SWAP_PENDING or
SHADOW_BUSY is set ends with PSLVERR and changes nothing. The staged taps are
not part of a bank and follow their own rule (see Taps).

APB errors
----------

Every access completes. The following end with PSLVERR and change nothing:

- an address outside the map above, or one that is not a multiple of 4;
- a write with PSTRB other than 0xF, to any address;
- a write to a read-only register or to SNAPSHOT;
- a RING_COUNT write whose field [4:0] is more than 16;
- a shadow-bank access while SWAP_PENDING or SHADOW_BUSY is set;
- a STAGED write or a LOAD request while LOAD_PENDING is set;
- a SNAPSHOT request while SNAPSHOT_PENDING is set, and a SNAPSHOT read while
  SNAPSHOT_VALID is clear;
- a commit request refused as described in Modes and commit.

A TAP_CTRL write with both LOAD and SNAPSHOT set is refused when either
request would be. A read with PSLVERR returns zero.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - a CD or ring table write and a commit with SWAP
     - the write is refused from the commit until the swap is applied and
       SHADOW_BUSY clears in the cycle in which ERROR_POWER takes the EPOW of
       the last segment tagged with the shadow bank
   * - a commit write and an admission in the same cycle
     - the commit applies at the following admission
   * - a LOAD request and an admission in the same cycle
     - the load is carried by the following admission
   * - a STAGED write and a pending load
     - the write is refused
   * - a SNAPSHOT request and a window end in the same cycle
     - the snapshot takes the next window end
   * - a tap load and a snapshot at the same window boundary
     - the snapshot holds the state after the earlier window, before the
       load
   * - an EVENTS clear and the same event
     - the bit stays set
   * - a reset and any request
     - the request is cancelled, and the first access after reset is
       served as usual

Flow control and targets
------------------------

The slice admits a segment only when the output FIFO has room for its whole
window. The FIFO holds 4,096 symbol times, 4,096 / LANES beats. Admission
reserves W / LANES beats of it, and each beat returns its credit when it
leaves ``m_axis``. Between admission and the output FIFO the datapath never
stalls, so a stalled sink backs up segment by segment to ``s_axis_tready``
and never corrupts or drops a segment in flight. Input gaps, sink stalls and
their timing change only when windows leave, never what they hold.

.. list-table::
   :header-rows: 1

   * - Target (LANES 4)
     - Figure
   * - throughput, sink ready, back to back
     - one segment admitted every 256 cycles
   * - latency, last input beat to first output beat of the same segment
     - at most 640 cycles for every possible window
   * - accuracy after convergence
     - output SNR within 0.2 dB of the float64 model of the same
       algorithm, 12 to 22 dB input SNR
   * - convergence
     - within 0.5 dB of steady state by the 24th segment of a slice, CMA
       for the first 8 segments and RDE after
   * - tracking
     - at most 0.5 dB loss at 50 krad/s against a fixed polarization, 12 to
       22 dB input SNR

Balikpapan-CPR interface specification
======================================

The slice takes 2,048-symbol segments of eight components (four subcarriers,
two polarizations each) on an AXI4-Stream input and returns a programmed
window of each segment, corrected by two cascaded stages, on an AXI4-Stream
output. An APB4 slave carries the registers, the coefficient and pilot tables
and the training capture. This document is what the testbench and the
reference model are written from. Where a behaviour is not stated here, it is
not guaranteed.

The algorithm is the one of "Joint Subcarrier Phase Recovery for Nonlinearity
Mitigation" (Secondini and Civelli), section "Joint subcarrier phase recovery
scheme". Stage 1 is its deterministic CPR with the MIMO filter C, stage 2 its
stochastic CPR with the Wiener bank D(i, l).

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

Below, a cycle is the clock period that ends with a rising edge, and a
signal's value in a cycle is the one sampled at that edge. A reset cycle is
one in which ``rst_n`` is sampled low, and the first cycle after reset is the
first one in which it is sampled high again.

``s_axis_tready``, ``m_axis_tvalid`` and ``s_apb_pready`` are driven straight
from registers that reset clears, and no input port reaches an output port
through logic. In the first reset cycle these three still show their values
from before the reset, but no transfer takes place in a reset cycle whatever
the ports show. They are low in every later reset cycle and in the first
cycle after reset.

Reset clears all control state: every segment in flight is dropped, a held
start beat (see Input framing and admission) is dropped, the staged, pending
and committed modes return to their reset values, the events, counters,
interrupt enables and capture state are cleared, and the active bank returns
to 0 with BANK_VALID clear. The C, D and pilot tables and the capture memory
keep their contents.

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
     - Dir
     - Width
     - Description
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
     - LANES x 160
     - LANES x 8 samples, 10-bit I and Q
   * - ``s_axis_tuser``
     - in
     - 14
     - segment start, pilot index and pilot phase
   * - ``m_axis_tvalid``
     - out
     - 1
     - output beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - sink ready
   * - ``m_axis_tdata``
     - out
     - LANES x 192
     - LANES x 8 samples, 12-bit I and Q
   * - ``m_axis_tuser``
     - out
     - LANES x 8
     - pilot flag per sample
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
     - 20
     - byte address
   * - ``s_apb_pwdata``, ``s_apb_prdata``
     - in, out
     - 32
     - write and read data
   * - ``s_apb_pstrb``
     - in
     - 4
     - write strobes; must be all ones on a write
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1 each
     - APB4 completion and error
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled event is set

Sample format and beat layout
-----------------------------

Components are numbered c = 0 to 7 in the order subcarrier 0 X, 0 Y, 1 X,
1 Y, ... 3 Y, so c = 2 x subcarrier + polarization. A beat carries LANES
consecutive symbol times, lane 0 first. Sample i = 8 x lane + c of a beat
occupies:

.. list-table::
   :header-rows: 1

   * - Stream
     - I
     - Q
   * - input
     - ``tdata[20i+9 : 20i]``
     - ``tdata[20i+19 : 20i+10]``
   * - output
     - ``tdata[24i+11 : 24i]``
     - ``tdata[24i+23 : 24i+12]``

All samples are two's complement integers. An input sample x is read as
x / 512 and an output sample z as z / 2,048, so the output carries two more
fraction bits than the input: a sample passed unchanged appears as exactly
4x. Output bit ``m_axis_tuser[i]`` is the pilot flag of sample i.

Input TUSER:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - SOS
     - segment start
   * - 8:1
     - PINDEX
     - pilot-table entry of the segment's first pilot
   * - 13:9
     - PHASE
     - position phi of the first pilot, 0 to 31

PINDEX and PHASE are read only on a beat with SOS set.

Input framing and admission
---------------------------

A segment is 2,048 / LANES beats. The beat with SOS set is its first beat,
symbol times 0 to LANES - 1. A segment can be admitted when a store slot and
a spectrum credit are free (see Flow control and targets).

``s_axis_tready`` is decided one cycle ahead from the slice's own state. It
never depends on the beat offered in the same cycle, so the source can see it
low on any beat and must hold the beat as AXI4-Stream requires.

- While a segment is open, ``s_axis_tready`` is high, except while a cut
  segment is padded (below).
- While no segment is open, ``s_axis_tready`` is high only when a segment can
  be admitted. A start beat accepted then is admitted in the next cycle.
- The cycle after a segment's last beat can accept the next start beat, so
  segments can follow each other without a gap, one every 2,048 / LANES
  cycles.

Admission takes the modes that were last committed (see Modes and commit)
and the start beat's PINDEX and PHASE. These stay with the segment to the end
of the pipeline. A commit write in the cycle in which a start beat is
accepted applies to that segment, because the segment is admitted in the next
cycle.

Errors at the input:

- A beat with SOS set while a segment is open and incomplete ends that
  segment early. The start beat is accepted and held inside the slice. The
  slice pads the remaining symbol times of the cut segment with zero samples,
  one beat per cycle from the next cycle, marks the segment aborted and sets
  FRAME_SHORT. The held beat leaves the hold in the first cycle after the
  last padding beat in which a segment can be admitted. It is admitted in the
  next cycle, with the modes committed at that cycle, and starts the new
  segment as usual. ``s_axis_tready`` is low from the cycle after the cut
  through the cycle in which the held beat leaves the hold.
- A beat without SOS while no segment is open is an orphan. It is accepted
  and discarded, and FRAME_ORPHAN is set. Because ``s_axis_tready`` is high
  between segments only when a segment can be admitted, an orphan offered
  while none can be admitted waits with ``s_axis_tready`` low, like a start
  beat would.

Samples of inactive subcarriers (subcarrier index at or above the committed
number of active subcarriers) are replaced by zero at the input.

Segment processing
------------------

Each admitted segment produces exactly W output symbols, the window symbols
s to s + W - 1 of the segment, in order, LANES per beat. A symbol's eight
samples always travel in one beat, and a beat is never partly filled because W
is a multiple of 4. ``m_axis_tlast`` is set on the last beat of each window.
Windows leave in the order their segments were admitted. The pilot flag of
every sample of symbol k is set when k >= phi and (k - phi) is a multiple of
P, for every segment, whatever its stages do.

A segment runs with stage 1 enabled when S1_EN was committed, the segment is
not aborted, its window is legal and BANK_VALID was set at its admission; and
likewise for stage 2 with S2_EN. A disabled stage is bypassed with the same
latency: stage 1 then uses theta = 0 and stage 2 the unit vector (1, 0), and
both pass a sample exactly.

Window legality
---------------

Pilots lie at p(n) = phi + nP, n >= 0. Symbol k uses its nearest pilot
n(k) = floor((k - phi + P/2) / P) and the interpolation offset
l = k - p(n(k)), which lies in [-P/2, P/2 - 1]. Stage 2 for symbol k uses the
pilots n(k) - N'_d to n(k) + N'_d, with N'_d = (N_d - 1) / 2. Stage 1 is exact
for samples 250 to 1,797 of a segment (the valid region), because C spans
lags -250 to 250 and the FFT is circular.

The window is checked at admission from the committed modes and the
segment's PHASE:

.. list-table::
   :header-rows: 1

   * - Committed stages
     - The window is legal when
   * - S2_EN set
     - phi < P, p(n(s) - N'_d) >= 250 and p(n(s + W - 1) + N'_d) <= 1,797
   * - S1_EN set, S2_EN clear
     - s >= 250 and s + W - 1 <= 1,797
   * - both clear
     - always

An illegal window is still delivered, W symbols with both stages bypassed,
and sets WINDOW_ILLEGAL. At P = 32 and N_d = 5, a 1,440-symbol window is legal
for the 12 phases that place a pilot between samples 250 and 261, with s
aligned to the pilot cells.

Arithmetic
----------

Every step below is integer arithmetic on two's complement values, exact
unless a rounding or saturation is stated. Two operations are used:

- rne(v / 2^k): v divided by 2^k and rounded to the nearest integer, ties to
  even (convergent rounding). For k = 0 it is v.
- sat_w(v): v clamped to [-2^(w-1), 2^(w-1) - 1].

A complex product (a + jb)(c + jd) is (ac - bd) + j(ad + bc), computed exactly
before any rounding. Products written in any other arrangement (three real
multiplications, for example) must give the same exact value.

Intensity
~~~~~~~~~

For symbol k and subcarrier q, with X and Y samples (xr, xi) and (yr, yi):

- S = xr^2 + xi^2 + yr^2 + yi^2 (unsigned, up to 2^20)
- I16[k][q] = min(floor(S / 16), 32,767); INT_SAT is set when S / 16
  exceeds 32,767 (S > 524,272) for any symbol of the segment.

Forward FFTs
~~~~~~~~~~~~

Two complex sequences of 2,048 points are formed:
u0[k] = (2 x I16[k][0], 2 x I16[k][1]) and u1[k] = (2 x I16[k][2], 2 x
I16[k][3]), as (real, imaginary). Each is transformed by the shared forward
core of "Shared FFT cores", section "Arithmetic", with W = 18 (FFT_W). The
input is u in natural order, and after the last stage element p holds bin
bitrev_11(p) and approximates DFT(u) / 2,048. Bins leave the unit in that
bit-reversed order.

The 16-bit twiddle of that section, W(q) = (round(16,384 cos(2 pi q /
2,048)), round(-16,384 sin(2 pi q / 2,048))), is also used below.

Unpacking, MIMO product and shift
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With Z0 and Z1 the two spectra, the four intensity spectra are, for bin k in
1 to 1,023 and N = 2,048:

- A_r = rne((Z_r[k] + Z_r[N - k]) / 2), A_i = rne((Z_i[k] - Z_i[N - k]) / 2)
- B_r = rne((Z_i[k] + Z_i[N - k]) / 2), B_i = rne((Z_r[N - k] - Z_r[k]) / 2)

with (A, B) from Z0 giving spectra F0 and F1, and from Z1 giving F2 and F3.
For bins 0 and 1,024 the spectra are real: F0 = Z0_r, F1 = Z0_i, F2 = Z1_r,
F3 = Z1_i at that bin.

For bin k in 1 to 1,023 and output subcarrier s:

- acc_s = sum over t of C[k][s][t] F_t[k] (complex, exact)
- T_s = sat_24(rne(acc_s / 2^7)), per component
- T'_s = sat_24(rne((T_s E(k m mod 2,048)) / 2^14)), per component, where
  E(q) = (W_r(q), -W_i(q)) is the conjugate twiddle and m is the first
  sample the segment needs (see Stage-1 output range).

For bins 0 and 1,024, with the real coefficients c0 and c1024 of the shared
row:

- T'_s[0] = sat_24(rne((sum over t of c0[s][t] F_t[0]) / 2^7))
- T_s[1024] = sat_24(rne((sum over t of c1024[s][t] F_t[1024]) / 2^7)), and
  T'_s[1024] = T_s[1024] for even m, sat_24(-T_s[1024]) for odd m.

The two inverse-FFT inputs are repacked from the Hermitian halves, for k in 1
to 1,023, per component and saturated with sat_24:

- Y0[k] = (T'_0r - T'_1i, T'_0i + T'_1r), Y0[N - k] = (T'_0r + T'_1i,
  T'_1r - T'_0i)
- Y1[k] and Y1[N - k] likewise from T'_2 and T'_3
- Y0[0] = (T'_0[0], T'_1[0]), Y0[1024] = (T'_0[1024], T'_1[1024]), and Y1 at
  bins 0 and 1,024 from T'_2 and T'_3.

Inverse FFTs and theta
~~~~~~~~~~~~~~~~~~~~~~

Each of Y0 and Y1 is transformed by the shared inverse core of "Shared FFT
cores", section "Arithmetic", with W = 24 (IFFT_W). The input is taken in
bit-reversed order, a[p] = Y[bitrev_11(p)].

After the last stage, a[n] is in natural order and approximates the inverse
DFT of Y with a 1 / 2,048 scale. Element n belongs to sample m + n of the
segment. The real part of the result of Y0 is subcarrier 0, its imaginary
part subcarrier 1, and Y1 gives subcarriers 2 and 3. For sample k = m + n:

- theta[k][q] = rne(a_q[n] / 2) mod 4,096, as an unsigned 12-bit angle in
  units of 2 pi / 4,096.

With stage 1 bypassed theta is 0.

Sine table and stage-1 rotation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The quarter-wave table holds T[j] = round(16,384 sin(pi j / 512)) for j = 0
to 256, so T[256] = 16,384. For a = 0 to 1,024 let
f(a) = T[a / 4] when a is a multiple of 4, and otherwise
f(a) = T[floor(a / 4)] + rne((T[floor(a / 4) + 1] - T[floor(a / 4)]) (a mod
4) / 4). Write theta = 1,024 Q + phase with Q in 0 to 3. Then, as (cos, sin):

.. list-table::
   :header-rows: 1

   * - Q
     - cos
     - sin
   * - 0
     - f(1,024 - phase)
     - f(phase)
   * - 1
     - -f(phase)
     - f(1,024 - phase)
   * - 2
     - -f(1,024 - phase)
     - -f(phase)
   * - 3
     - f(phase)
     - -f(1,024 - phase)

theta = 0 gives exactly (16,384, 0). Both polarizations of subcarrier q are
rotated by theta[k][q], y = x exp(-j theta):

- y_r = sat_12(rne((x_r cos + x_i sin) / 2^12))
- y_i = sat_12(rne((x_i cos - x_r sin) / 2^12))

so that theta = 0 gives y = 4x.

Pilot estimates
~~~~~~~~~~~~~~~

Pilot n of a segment uses pilot-table entry e = (PINDEX + n) mod 256. Bits
2c and 2c + 1 of the entry are bI and bQ of component c, and the pilot
symbol is q = (1 - 2 bI, 1 - 2 bQ). The preliminary estimate is
v[n][c] = y[p(n)][c] conj(q), that is
(sat_13(y_r q_r + y_i q_i), sat_13(y_i q_r - y_r q_i)). The saturation acts
only when both parts of y are -2,048 and the sum reaches 4,096.

Wiener estimate
~~~~~~~~~~~~~~~

For symbol k, row r = l + P/2 (0 to P - 1) and tap slot j + 2 for pilot lag
j = -N'_d to N'_d (N_d = 3 uses slots 1 to 3):

- acc[c] = sum over c' and j of D[r][c][c'][j + 2] v[n(k) + j][c'], a real
  tap times a complex estimate, exact
- v^[c] = rne(acc[c] / 2^14), clamped to [-32,767, 32,767], per
  component.

Normalization
~~~~~~~~~~~~~

The unit vector u = (u_r, u_i), 1.0 = 16,384, is found from v^ = (a0, b0)
with two squares and two scalings. The reciprocal square root comes from a
bipartite table, a sum of two table reads with no multiplication.

1. If a0 = b0 = 0, u = (16,384, 0) and the estimate is zero (see EST_ZERO).
2. If b0 = 0, u = (16,384, 0) for a0 > 0 and (-16,384, 0) for a0 < 0. If
   a0 = 0, u = (0, 16,384) for b0 > 0 and (0, -16,384) for b0 < 0.
3. Otherwise, let g be the largest integer in 0 to 14 with
   max(abs(a0), abs(b0)) 2^g < 2^15, a = a0 2^g, b = b0 2^g and
   R = a^2 + b^2. If R >= 2^30, R' = floor(R / 4) and e = 1, else R' = R and
   e = 0, so R' lies in 2^28 to 2^30 - 1.
4. Table index: o = 1 when R' >= 2^29, else 0, and
   t = floor(R' / 2^(14 + o)) - 16,384 (0 to 16,383), split into
   t0 = floor(t / 512), t1 = floor(t / 16) mod 32 and t2 = t mod 16.
5. y1 = RSA[o][t0][t1] + RSB[o][t0][t2], with
   RSA[o][t0][t1] = round(2^17 / sqrt(x_a)),
   x_a = 2^o (1 + (512 t0 + 16 t1 + 8) / 2^14), and
   RSB[o][t0][t2] = round(-2^16 x_b^(-3/2) 2^o (t2 - 7.5) / 2^14),
   x_b = 2^o (1 + (512 t0 + 256) / 2^14). round is to the nearest integer
   on the float64 value, and RSA lies in 65,544 to 131,040.
6. u_r = clamp(rne(a y1 / 2^(17 + e))), u_i = clamp(rne(b y1 / 2^(17 + e))),
   where clamp limits to [-16,384, 16,384].

The output sample is z = y conj(u):

- z_r = sat_12(rne((y_r u_r + y_i u_i) / 2^14))
- z_i = sat_12(rne((y_i u_r - y_r u_i) / 2^14))

With stage 2 bypassed u = (16,384, 0), so z = y. The magnitude of u is within
7 x 10^-5 of 16,384 for every v^ of step 3.

Stage-1 output range
~~~~~~~~~~~~~~~~~~~~

Stage 1 delivers samples m to e of the segment to stage 2 and stage 2 uses
only those. When stage 2 runs, m = LANES floor(p(n(s) - N'_d) / LANES) and
e = p(n(s + W - 1) + N'_d). Otherwise m = LANES floor(s / LANES) and
e = s + W - 1.

Zero estimates and other invariants
-----------------------------------

The arithmetic gives these properties:

- abs(z) equals abs(y) within one LSB of the 12-bit output for every sample
  with abs(y) at most 2,047. A larger y can saturate once rotated.
- With C all zero and D the identity (tap 16,384 at c' = c and j = 0, zero
  elsewhere), every window sample equals 4x, provided every pilot arrives as a
  positive real multiple of its table symbol. Only then are the estimates
  positive real, so that step 2 of the normalization returns (16,384, 0).
- Each segment yields exactly W symbols, in order, with the pilot flags above.

The testbench checks the first and the last on every segment, and the second
in the test that loads that table setting.

When stage 2 runs and v^ of a window symbol is zero on a component of an
active subcarrier, EST_ZERO is set. An all-zero segment therefore leaves the
slice as zeros, unrotated, with EST_ZERO set.

Registers
---------

The APB data bus is 32 bits and every register and table word is 32 bits at
a 4-byte aligned address. Registers answer without wait states. Table and
capture accesses insert wait states. In the LANES 1 build a D table access
shares the table's port with the datapath, which reads the table once for
every window symbol as it passes stage 2, also when stage 2 is bypassed. An
access that meets a window inserts at most W + 5 wait states, where W is the
length of that window, and at most 1,553 with the longest window. Symbols
that stage 2 receives outside the window do not read the table. The access
is served before the next window begins and never waits for two windows.
Other table and capture accesses insert at most 4 wait states.

Every access is decided in its setup cycle, the cycle with PSEL high and
PENABLE low. Whether it ends with PSLVERR, the value a register read returns
and the effect of a register write are those of that cycle, and a table
access is then carried out in its wait states. Where this specification
speaks of the cycle of a write, it means that setup cycle.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ID
     - RO
     - 0x4250_0100
     - identification
   * - 0x04
     - CTRL
     - RW
     - 0x3F
     - [0] S1_EN, [1] S2_EN, [3:2] NSUB (active subcarriers - 1), [4] P32
       (P = 32 when set, 16 when clear), [5] ND5 (N_d = 5 when set, 3 when
       clear)
   * - 0x08
     - WINDOW
     - RW
     - 0x05A0_0130
     - [10:0] START s, [26:16] LENGTH W
   * - 0x0C
     - COMMIT
     - WO
     - 0
     - [0] REQUEST, [1] SWAP
   * - 0x10
     - STATUS
     - RO
     - 0
     - [0] SWAP_PENDING, [1] SHADOW_BUSY, [2] ACTIVE_BANK, [3] BANK_VALID,
       [4] CAPTURE_ARMED, [5] CAPTURE_BUSY, [6] COMMIT_PENDING
   * - 0x14
     - EVENTS
     - RW1C
     - 0
     - sticky events, see below
   * - 0x18
     - IRQ_EN
     - RW
     - 0
     - one enable per event bit
   * - 0x1C
     - CAPTURE
     - WO
     - 0
     - [0] ARM
   * - 0x20
     - SEG_IN
     - RO
     - 0
     - segments admitted, modulo 2^32, each counted from the second cycle
       after its admission, one cycle after ACTIVE_CTRL, ACTIVE_WINDOW and
       the pending bits change
   * - 0x24
     - SEG_OUT
     - RO
     - 0
     - windows completed by stage 2, modulo 2^32
   * - 0x28
     - ACTIVE_CTRL
     - RO
     - 0x3F
     - CTRL as applied at the latest admission
   * - 0x2C
     - ACTIVE_WINDOW
     - RO
     - 0x05A0_0130
     - WINDOW as applied at the latest admission

Unused bits read as zero and are ignored on writes. Write-only registers read
as zero.

The reset window (start 304, length 1,440) is centred in the stage-1 valid
region. At the reset modes (both stages, P = 32, N_d = 5) it is legal for
PHASE 0 only, where the pilots at samples 256 and 1,792 bound the samples
stage 2 needs, and a segment with any other phase sets WINDOW_ILLEGAL. With
stage 2 off it is legal for every phase.

Events (EVENTS and IRQ_EN bit positions):

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
     - Set when
   * - 0
     - FRAME_SHORT
     - a segment was cut short by a segment start
   * - 1
     - FRAME_ORPHAN
     - a beat arrived outside a segment
   * - 2
     - WINDOW_ILLEGAL
     - a segment's window was illegal for its phase
   * - 3
     - INT_SAT
     - an intensity saturated
   * - 4
     - EST_ZERO
     - a zero Wiener estimate was found on an active component
   * - 5
     - CAPTURE_DONE
     - a training capture completed
   * - 6
     - BANK_INVALID
     - a segment was admitted while BANK_VALID was clear

Writing one to an EVENTS bit clears it. When an event is raised in the same
cycle as its clearing write, the event stays set. ``irq`` is high while any
bit of EVENTS AND IRQ_EN is set.

Modes and commit
----------------

CTRL and WINDOW are staged registers. Writing them changes nothing in the
datapath. A write of COMMIT with REQUEST set asks for the staged values to be
applied:

- The request ends with PSLVERR and changes nothing when the staged window
  is not W in 4 to 1,548 in steps of 4 with s + W <= 2,048, or when a request
  is already pending (COMMIT_PENDING set).
- Otherwise the staged CTRL and WINDOW are copied into a pending set at that
  write, COMMIT_PENDING is set, and SWAP_PENDING is set if SWAP was set.
  Later staged writes do not change the pending set.
- The next admission applies the pending set, and swaps the table banks if
  SWAP_PENDING is set. That segment is the first to use them. Both pending
  bits clear in the same cycle. A commit write in the same cycle as an
  admission is applied at the following admission.

A COMMIT write with REQUEST clear does nothing. After reset the committed
modes are the reset values of CTRL and WINDOW.

Table banks
-----------

Each of the C, D and pilot tables has two banks. The datapath reads the
active bank given by each segment's tag, taken at its admission. The APB
reaches only the other (shadow) bank. ACTIVE_BANK shows the active bank.
After reset bank 0 is active and BANK_VALID is clear. BANK_VALID is set by
the first bank swap applied after reset. Segments admitted while it is clear
run with both stages bypassed and set BANK_INVALID. Firmware therefore loads
the shadow bank and commits a swap after every reset.

SHADOW_BUSY is set while any segment tagged with the shadow bank has not yet
completed stage 2. Any table access while SWAP_PENDING or SHADOW_BUSY is set
ends with PSLVERR and changes nothing.

.. list-table::
   :header-rows: 1

   * - Table
     - Byte address
     - Word index
     - Word layout
   * - C
     - 0x10000 + 4 x index
     - row x 16 + s x 4 + t, row 0 to 1,023
     - rows 1 to 1,023 (bin k = row): [15:0] real, [31:16] imaginary of
       C[k][s][t]; row 0: [15:0] c0[s][t], [31:16] c1024[s][t]
   * - D
     - 0x20000 + 4 x index
     - r x 512 + c x 64 + c' x 8 + slot, slot 0 to 4
     - [15:0] tap, [31:16] zero
   * - pilot
     - 0x30000 + 4 x index
     - entry 0 to 255
     - [15:0] symbols, [31:16] zero

C coefficients are 16-bit with 7 fraction bits and D taps 16-bit with 14
fraction bits. A word index with slot 5 to 7 in D is unmapped. Reads of the
shadow bank return what was last written. Upper bits written as nonzero in D
and pilot words are ignored and read back as zero.

Training capture
----------------

Writing CAPTURE with ARM set arms a capture (CAPTURE_ARMED) unless a capture
is already armed or busy, in which case the write has no effect. The capture
records the next admitted segment: its 2,048 x 4 intensities I16 and its
preliminary estimates v for every pilot at a sample from m to e. An ARM
write in the same cycle as an admission records the following admitted
segment. From the captured segment's admission until the capture ends
CAPTURE_BUSY is set. When both the intensities and the estimates of a segment
that was not aborted are recorded, CAPTURE_ARMED and CAPTURE_BUSY clear, and
CAPTURE_DONE is set in the next cycle.

A segment cut short is known to be aborted only when its last intensity has
been recorded. The capture then stays armed and passes to the next segment
admitted after the aborted one:

- If that segment was already admitted, CAPTURE_BUSY stays set and the
  capture records it.
- Otherwise CAPTURE_BUSY clears in the cycle after the aborted segment's last
  intensity, while CAPTURE_ARMED stays set, and the next admission sets
  CAPTURE_BUSY again.

CAPTURE_DONE is not set for an aborted segment, and a capture read is refused
throughout, because CAPTURE_ARMED stays set.

A reset ends a capture in progress. Every intensity or estimate word
recorded before the first reset cycle holds its new value, and every other
word keeps its previous contents.

.. list-table::
   :header-rows: 1

   * - Data
     - Byte address
     - Word index
     - Word layout
   * - intensities
     - 0x40000 + 4 x index
     - 2k + j, k = 0 to 2,047, j = 0, 1
     - [15:0] I16[k][2j], [31:16] I16[k][2j + 1]
   * - estimates
     - 0x48000 + 4 x index
     - 8n + c, n = 0 to 127
     - [15:0] real, [31:16] imaginary of v[n][c], sign-extended

Estimate words of pilots outside m to e keep their previous contents. The
capture memory is read-only. A read while CAPTURE_ARMED or CAPTURE_BUSY is
set ends with PSLVERR.

APB errors
----------

Every access completes. The following end with PSLVERR and change nothing:

- an address outside the map above, or one that is not a multiple of 4;
- a write with PSTRB other than 0xF, to any address (register, table,
  capture or unmapped);
- a write to a read-only register or to the capture memory;
- a table access while SWAP_PENDING or SHADOW_BUSY is set;
- a capture read while CAPTURE_ARMED or CAPTURE_BUSY is set;
- a commit request refused as described in Modes and commit.

Flow control and targets
------------------------

The slice accepts a segment only when every buffer after the input has room
for it, so a stalled sink backs up segment by segment to ``s_axis_tready``
and never corrupts or drops a segment in flight. Input gaps, sink stalls and
TVALID gaps never change the data.

.. list-table::
   :header-rows: 1

   * - Target (LANES = 4)
     - Value
   * - throughput with the sink always ready
     - one segment accepted every 512 cycles, back to back
   * - latency from a segment's last input beat to its first output beat
     - at most 1,600 cycles, for every legal window, sink ready
   * - accuracy
     - output SNR, pilots excluded, within 0.1 dB of a float64 model of the
       same algorithm, for input SNR from 12 to 22 dB

With the sink ready the LANES 1 build accepts one segment every 2,048 cycles.

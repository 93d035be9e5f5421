Shared FFT cores
================

The forward core ``bcpr_fft_fwd`` and the inverse core ``bcpr_fft_inv``
compute 2,048-point transforms on a stream of 1, 2, 4 or 8 complex points
per beat. Both are radix-2^4 pipelines of single-delay-feedback (SDF)
stages, eleven radix-2 butterfly stages taken in groups of 4, 4 and 3, with
the factors inside a group built from shifts and adds and a general twiddle
between groups. The CPR slice uses them for its intensity spectra and its
phase estimates, and the equalizer block uses them at 2 and 8 lanes.

The result is bit for bit the same for every lane count. The arithmetic below
is the whole contract for the data, and the framing section for the timing.

Ports and parameters
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Core
     - Default
     - Meaning
   * - ``LANES``
     - both
     - 4
     - points per beat, 1, 2, 4 or 8
   * - ``W``
     - both
     - 18 (forward), 24 (inverse)
     - bits of I and of Q
   * - ``TRANSFORMS``
     - inverse
     - 1
     - independent transforms that share the control and move in lockstep

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock, rising edge
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``in_valid``
     - in
     - 1
     - a beat is on ``in_data``
   * - ``in_data``
     - in
     - TRANSFORMS x LANES x 2W
     - one beat of points
   * - ``in_last``
     - in
     - 1
     - marks the last beat of a block (not read, see Framing)
   * - ``out_valid``
     - out
     - 1
     - a beat is on ``out_data``
   * - ``out_data``
     - out
     - TRANSFORMS x LANES x 2W
     - one beat of results
   * - ``out_first``
     - out
     - 1
     - first beat of a block, with ``out_valid``
   * - ``out_last``
     - out
     - 1
     - last beat of a block, with ``out_valid``

The forward core has TRANSFORMS = 1. Lane l of transform t is the field
starting at bit 2W (t LANES + l), with I in the low W bits and Q in the high
W bits, both two's complement. Beat b of a block carries element
p = LANES b + l in lane l, on the input and on the output.

The forward core takes a block in natural order (element p is sample p) and
returns it in bit-reversed order (element p is bin bitrev_11(p)). The inverse
core takes a block in bit-reversed order (element p is bin bitrev_11(p)) and
returns it in natural order (element p is sample p).

Framing and latency
-------------------

Both cores have no backpressure. A block is exactly 2,048 / LANES beats with
``in_valid`` high, and any number of idle cycles may fall between or inside
blocks. The cores count beats from reset, so the block boundaries follow
from the count alone and ``in_last`` is not read. The bound checkers hold
``in_last`` to the count. Reset drops every block in flight.

Every stage takes one beat a cycle and drains the tail of the previous block
one beat a cycle whether or not new beats arrive. A block therefore leaves
gap-free once its last beat is in, and blocks may follow back to back. The
latency from the cycle of the last input beat to the cycles of
``out_first`` and ``out_last`` is fixed for each lane count and does not
depend on the input gaps or on TRANSFORMS.

.. list-table::
   :header-rows: 1

   * - Core
     - LANES
     - in_last to out_first
     - in_last to out_last
   * - forward
     - 1
     - 43
     - 2,090
   * - forward
     - 2
     - 43
     - 1,066
   * - forward
     - 4
     - 43
     - 554
   * - forward
     - 8
     - 43
     - 298
   * - inverse
     - 1
     - 47
     - 2,094
   * - inverse
     - 2
     - 47
     - 1,070
   * - inverse
     - 4
     - 47
     - 558
   * - inverse
     - 8
     - 47
     - 302

The figures are cycles from the cycle in which the last beat of a block is
accepted. out_last follows out_first by 2,048 / LANES - 1 cycles.

Structure
---------

A stage whose half-span is at least LANES is a delay-feedback stage, in
which every lane runs its own butterfly and the lanes share one delay memory
word. A stage whose half-span is below LANES pairs lanes inside a beat, so
LANES 8 has three such stages (forward stages 8 to 10, inverse stages 0 to
2) and LANES 1 none.

.. list-table::
   :header-rows: 1

   * - Stage kind
     - Forward stages
     - Inverse stages
     - Pipeline cycles
   * - halving, -j folded into the add and subtract
     - 0, 4, 8, 10
     - 0, 1, 4, 5, 8, 9
     - 2
   * - W8 or W16 factor from shifts and adds
     - 1, 2, 5, 6, 9
     - 2, 3, 6, 7, 10
     - 5
   * - general twiddle, three real multiplications
     - 3, 7
     - before 4 and 8
     - 5

A general twiddle position takes three multiplications per lane (per lane
and transform in the inverse core), so a forward core has 2 x LANES x 3 of
them, 24 at LANES 4. Inside a group the only products are by C, S and K,
built from shifts and adds. The factor paths register the operand, the
constant products and their sums before the rounding, and the twiddle
products register the pre-add, the products and the post-add.

Arithmetic
----------

Every step is integer arithmetic on two's complement values, exact unless a
rounding or a saturation is stated:

- rne(v / 2^k): v divided by 2^k and rounded to the nearest integer, ties to
  even (convergent rounding). For k = 0 it is v.
- sat_W(v): v clamped to [-2^(W-1), 2^(W-1) - 1].
- A complex product (a + jb)(c + jd) is (ac - bd) + j(ad + bc), formed
  exactly before any rounding, and rounding and saturation act on each
  component.

The twiddle is W(q) = (round(16,384 cos(2 pi q / 2,048)),
round(-16,384 sin(2 pi q / 2,048))), rounded to the nearest integer (no value
is a tie), and E(q) = W(-q) = (W_r(q), -W_i(q)) is its conjugate. The
constant factors inside a group are entries of the same table:

.. list-table::
   :header-rows: 1

   * - m
     - W(128 m)
     - E(128 m)
   * - 0
     - (16,384, 0)
     - (16,384, 0)
   * - 1
     - (C, -S)
     - (C, S)
   * - 2
     - (K, -K)
     - (K, K)
   * - 3
     - (S, -C)
     - (S, C)
   * - 4
     - (0, -16,384), that is -j
     - (0, 16,384), that is j
   * - 5
     - (-S, -C)
     - (-S, C)
   * - 6
     - (-K, -K)
     - (-K, K)
   * - 7
     - (-C, -S)
     - (-C, S)

with C = round(16,384 cos(pi / 8)) = 15,137, S = round(16,384 sin(pi / 8)) =
6,270 and K = round(16,384 / sqrt(2)) = 11,585. The W8 factors are the rows
with even m.

The eleven stages s = 0 to 10 form three groups, which start at stages
G = 0, 4 and 8 and hold 4, 4 and 3 stages. bitrev_11(p) is p with its 11
bits in reverse order.

Forward transform
~~~~~~~~~~~~~~~~~

The input is x[p] = u[p] for p = 0 to 2,047. Stage s works on half-span
h = 1,024 / 2^s. For every block start b that is a multiple of 2h and every
i in 0 to h - 1, with a = x[b + i] and c = x[b + i + h], the butterfly forms
the exact values v = a + c for position b + i and v = a - c for position
b + i + h. Each position p then receives

- x[p] = sat_W(rne(v w / 2^15)), per component of the exact product v w,

where the factor w of position p is 16,384 (so that x[p] =
sat_W(rne(v / 2))) unless the table below gives another.

A position marked -j in the table receives x[p] = -j y = (y_i, -y_r), where
y = sat_W(rne(v / 2)). The product by -j is exact and is not saturated, so
the imaginary part can be +2^(W-1). Such an element is always a second
operand c of the next stage, which forms a + c and a - c exactly with it.

In group G, L = 2,048 / 2^G is the span and r = p mod L. The bits of r give
k1 = bit log2(L) - 1, k2 = bit log2(L) - 2, k3 = bit log2(L) - 3,
k4 = bit log2(L) - 4 and n5 = r mod (L / 16).

.. list-table::
   :header-rows: 1

   * - Stage
     - Positions
     - Factor
   * - G (0, 4, 8)
     - k1 and k2 set (r >= 3L/4)
     - -j
   * - G + 1 (1, 5, 9)
     - k3 set, m = k1 + 2 k2
     - m = 0: none; m = 1: W(256) = (K, -K); m = 2: -j;
       m = 3: W(768) = (-K, -K)
   * - G + 2 (2, 6)
     - k4 set, m = k1 + 2 k2 + 4 k3
     - m = 4: -j; any other m: W(128 m)
   * - G + 3 (3, 7)
     - every position
     - W(n5 (k1 + 2 k2 + 4 k3 + 8 k4) 2^G)

Stage 10 has no factor. The general twiddles of stages 3 and 7 are products
at every position, with no exception for W(512) or W(0), and their index is
below 2,048. Stage 3 uses q = n5 m with n5 = p mod 128, and stage 7 uses
q = 16 n5 m with n5 = p mod 8, m = k1 + 2 k2 + 4 k3 + 8 k4 in both.

After stage 10, element p holds bin bitrev_11(p) and approximates
DFT(u)[bitrev_11(p)] / 2,048.

Inverse transform
~~~~~~~~~~~~~~~~~

The input is a[p] = Y[bitrev_11(p)] for p = 0 to 2,047. Stage s works on
half-span h = 2^s. For every block start b that is a multiple of 2h and every
i in 0 to h - 1, with the second operand's position p2 = b + i + h:

- t = a[p2] w, the exact product
- a[b + i] = sat_W(rne((2^14 a[b + i] + t) / 2^15)), per component
- a[p2] = sat_W(rne((2^14 a[b + i] - t) / 2^15)), per component,
  both from the old a[b + i]

In group G the bits of p2 give e0 = bit G, e1 = bit G + 1 and e2 = bit G + 2.
The factor w is (16,384, 0) except where the table below gives another.

.. list-table::
   :header-rows: 1

   * - Stage
     - Second operands
     - Factor
   * - G + 1 (1, 5, 9)
     - every one
     - E(512 e0), that is j when e0 is set
   * - G + 2 (2, 6, 10)
     - every one, m = e0 + 2 e1
     - E(256 m)
   * - G + 3 (3, 7)
     - every one, m = e0 + 2 e1 + 4 e2
     - E(128 m)

Before the first stage of the groups G = 4 and 8 (before stages 4 and 8)
every element is multiplied by a general twiddle:

- a[p] = sat_W(rne((a[p] E(q)) / 2^14)), per component of the exact
  product. For q = 0 the element is unchanged.

The index q comes from n = p mod 2^G and the bits d0 = bit G, d1 = bit G + 1,
d2 = bit G + 2 and d3 = bit G + 3 of p:

.. list-table::
   :header-rows: 1

   * - Before stage
     - q
   * - 4
     - 8 n (8 d0 + 4 d1 + 2 d2 + d3)
   * - 8
     - n (4 d0 + 2 d1 + d2)

q stays below 2,048. After stage 10, a[n] is in natural order and
approximates the inverse DFT of Y with a 1 / 2,048 scale, that is
sum over k of Y[k] exp(2 pi j k n / 2,048) / 2,048.

Range
~~~~~

Every input code is legal, the most negative one included. The exact values
above are formed at full width in the cores, so no stage wraps, and the only
limits on a result are the saturations stated.

Accuracy
--------

The unit tests compare every block bit for bit with a model of the
arithmetic above and, where nothing saturates, with the exact transform in
float64.

Forward: the error of a bin against DFT(u) / 2,048, as a complex magnitude,
is at most e_11, where e_0 = 0 and

- e_(s+1) = g_s e_s + M d_s + sqrt(2) / 2

for stage s, with M the largest input magnitude abs(u[p]). d_s and g_s are
the largest error and magnitude, relative to 16,384, of the factors of stage
s against the exact ones: 0 and 1 for stages 0, 4, 8 and 10 (the product by
-j is exact), 2.051 x 10^-5 and 1 for the W8 stages 1, 5 and 9,
2.051 x 10^-5 and 1.0000116 for the W16 stages 2 and 6, and 4.26 x 10^-5 and
1.0000416 for the general twiddles of stages 3 and 7. The bound holds while
nothing saturates. The unit tests apply it at W = 18 to every block with
M <= 0.99 x 2^17 = 129,761, where the 1 % headroom covers the growth from
rounding and factor gains, and compare the other blocks bit for bit only.
For M = 129,761 the bound is about 32.

Inverse: the RMS error over a block against the inverse DFT / 2,048 is at
most 2.8 + 2 x 10^-4 R, where R is the RMS of the exact result, for blocks
whose input I and Q parts all lie within 0.7 x 2^(W-1) in magnitude. Each
of the 13 roundings (eleven stages and two twiddles) adds at most 0.71 in
magnitude and later stages halve its energy, which gives 2.7, and the
factors add at most 2 x 4.3 x 10^-5 + 5 x 2.1 x 10^-5 of the output RMS.

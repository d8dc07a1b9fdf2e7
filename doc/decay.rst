Decay corrector
===============

The decay corrector (``cbd_decay``) gives every frame a decay factor F and multiplies the frame's
counts by it. For frame k with start B(k), length L(k) and the reference time ``T_REF``, all in
ticks, and the rate R in half-lives per tick,

    x1 = (B(k) - T_REF) x R,    x2 = L(k) x R,    F = 2^x1 x g(x2),

    g(x) = x ln2 / (1 - 2^-x),    g(0) = 1.

The first term brings the frame start back to ``T_REF``, and g turns the counts collected over the
frame into the rate at its start. The difference B(k) - ``T_REF`` is taken modulo 2^49 and read as a
signed number, like every time compare in the block, so ``T_REF`` may lie up to 2^48 ticks (7.2 days)
on either side of the frame start, and the time base may wrap in between. A frame that starts before
``T_REF`` gets a negative x1 and F below 1. For a truncated frame, L(k) is the actual length.

F leaves the unit as a normalized 32-bit mantissa and an exponent, F = ``mant`` x 2^``exp``. A
corrected count is the exact 72-bit product count x ``mant``, and its value is that product times
2^``exp``. The record builder keeps both the raw and the corrected value.

Operation
---------

All arithmetic goes through one word-serial multiplier (``cbd_serial_mult``). A small sequencer in
``cbd_decay`` loads it step by step, and two constant tables supply 2^f and g. A factor takes these
steps:

#. The multiplier adds ``start`` and the complement of ``t_ref`` to form the signed offset.
#. The magnitude of the offset times ``R_MANT`` gives an 81-bit product. We take the one's
   complement of a negative offset rather than negating it, which costs one tick of offset. That
   moves x1 by R, about 2^-35 half-lives at the shortest half-life, below the last fraction bit.
#. The product is shifted right by ``R_SHIFT`` - 32, 27 bits or 1 bit per cycle, so that it holds x1
   with 32 fraction bits. For a negative offset we invert these bits, which gives floor and fraction
   of x1 directly (again within 2^-32).
#. The top 10 fraction bits select a segment of the 2^f table. We read both nodes of the segment in
   two cycles, and the multiplier interpolates with the remaining 22 bits. The result e = 2^f is
   kept with 31 fraction bits.
#. ``length`` times ``R_MANT``, shifted the same way, gives x2 with 32 fraction bits. Its whole part
   selects a region of the g table, the region gives the segment width and index offset, and the
   multiplier interpolates between two nodes as before.
#. The multiplier forms e x g, and a leading-one search over 8 bit positions normalizes it. The
   exponent is floor(x1) plus the position of the leading one, and saturates as described below.

A count is loaded as five 8-bit words against the factor mantissa, and the carry-save result is
resolved in three cycles. ``o_corr`` is the exact product.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``i_start``
     - in
     - One-cycle request to compute the factor of ``i_desc``
   * - ``i_desc``
     - in
     - Frame descriptor (``frame_desc_t``). It must stay stable from ``i_start`` until
       ``o_factor_valid``. The index and the truncated flag are not used here.
   * - ``o_busy``
     - out
     - High while a factor is pending or being computed, or a count is being corrected
   * - ``o_factor_valid``
     - out
     - One-cycle pulse when ``o_factor`` holds the new factor
   * - ``o_factor``
     - out
     - ``decay_factor_t``: ``mant`` with its top bit set and signed ``exp``. Held until the next
       factor is ready. After reset it is 1.0 (``mant`` = 0x8000_0000, ``exp`` = -31).
   * - ``i_count_valid``, ``o_count_ready``, ``i_count``
     - in, out, in
     - 40-bit count to correct with the current factor, taken when valid and ready are both high
   * - ``o_corr_valid``
     - out
     - One-cycle pulse with each result, in the order the counts were taken
   * - ``o_corr``
     - out
     - ``i_count`` x ``o_factor.mant``, 72 bits, exact

Sequencing rules:

* ``i_start`` may be asserted in any cycle in which no factor is pending or in progress, including
  while a count is being corrected. A count taken before or in the same cycle as ``i_start`` is
  corrected with the previous factor, and the new factor is computed after it.
* ``o_count_ready`` is high only when the unit is idle with no factor pending, and low during reset.
  Counts are therefore taken one at a time, and none is taken while a factor is computed.
* A reset abandons any factor or count in progress without a pulse and returns ``o_factor`` to 1.0.
  The unit accepts ``i_start`` or a count in the first cycle after reset.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycles
   * - ``o_factor_valid`` after the ``i_start`` cycle
     - 60 + 2A, where A = floor((``R_SHIFT`` - 32) / 27) + ((``R_SHIFT`` - 32) mod 27)
   * - The same for the isotopes below
     - 76 (75 s) to 100 (78 h)
   * - ``o_corr_valid`` after the count handshake cycle
     - 9
   * - Counts accepted back to back
     - one every 10 cycles

A frame lasts at least 450,000 cycles and needs one factor and a few hundred counts, so the unit is
busy for well under 1% of a frame.

Rate format
-----------

Software programs R, the reciprocal of the half-life in ticks, as a mantissa and a shift:

    R = ``R_MANT`` x 2^-``R_SHIFT`` half-lives per tick (``R_MANT`` 32 bits, ``R_SHIFT`` 7 bits).

To get full precision, choose ``R_SHIFT`` so that ``R_MANT`` has bit 31 set, that is
``R_SHIFT`` = 31 - floor(log2 R) and ``R_MANT`` = round(R x 2^``R_SHIFT``). For F-18 (109.77 min)
at 450 MHz, a half-life is 109.77 x 60 x 450e6 = 2.96379e12 ticks, so R = 3.374058e-13 = 2^-41.43,
``R_SHIFT`` = 73 and ``R_MANT`` = 0xBDF1_4DAE (3,186,707,886).

.. list-table::
   :header-rows: 1

   * - Half-life
     - ``R_MANT``
     - ``R_SHIFT``
   * - 75 s
     - 0x824F_FF4B
     - 66
   * - 20 min
     - 0x824F_FF4B
     - 70
   * - 109.77 min (F-18)
     - 0xBDF1_4DAE
     - 73
   * - 78 h
     - 0x8E90_6841
     - 78

A normalized mantissa keeps R within 2^-32 of the intended value. The unit multiplies by the full
mantissa, so an unnormalized ``R_MANT`` is computed just as exactly, but R itself is then coarser.

Word-serial multiplier
----------------------

The multiplier follows the word-serial structure of "Bit-Parallel Word-Serial Multiplier in
GF(2^233) and Its VLSI Implementation" (section "Bit-Parallel Word-Serial (BPWS) Multiplier"), in
integer form. The serial operand enters one word per cycle, most significant word first, and each
word's partial products against the 32-bit parallel operand are added to the accumulator shifted
left by one word. The accumulator is kept as a sum and carry pair (81 bits each), so a step is a row
of AND gates and a tree of 3:2 compressors with no carry propagation. The serial operand takes as
many words as it needs: 7 for the 49-bit offset, 5 for a length, a count or g, 4 and 3 for the
interpolation fractions. The accumulator can be preloaded, which is how an interpolation adds the
first node to slope x fraction. A 27-bit adder then resolves the pair in three cycles, least
significant chunk first.

We chose 8-bit words. With carry-save accumulation any word width up to 32 fits the 2222 ps cycle,
since a step is 10 rows into 2, about five compressor levels. The width therefore only trades area
against cycles. Eight bits halve the compressor tree against 16 bits, and a count still takes 10
cycles, inside the 16-cycle limit. The longest carry path is the 27-bit chunk add, against about
1100 ps for a 32-bit add at the slow corner.

Tables
------

Both tables are constant case functions in ``cbd_decay_tables.sv``, written by
``rtl/gen/gen_decay_tables.py``. Every read is registered before use. Values are scaled by 2^32 and
rounded. Linear interpolation of a convex function always lies above it, so the generator lowers
each node by half the largest chord error of its two segments, which centres the error around zero.
Each case has one wildcard item for the unused top quarter of the index. Without it Yosys infers a
ROM, which the layout flow refuses past 4,096 bits, and gives every ROM its own output register.

.. list-table::
   :header-rows: 1

   * - Table
     - Nodes x bits
     - Segments
     - Interpolation error
   * - 2^f, f in [0, 1)
     - 1025 x 33
     - 1024 of 2^-10
     - 2^-25.05
   * - g(x), x in [0, 64)
     - 1505 x 38
     - 1504, by region below
     - 2^-23.49

The g table needs fine segments near zero, where g''/g is largest (0.08), and up to about x = 8. A
uniform table at the finest step would need 16,384 nodes. The regions are:

.. list-table::
   :header-rows: 1

   * - x2 (half-lives)
     - Segment width
     - Nodes
   * - 0 to 3
     - 2^-8
     - 768
   * - 3 to 6
     - 2^-7
     - 384
   * - 6 to 8
     - 2^-6
     - 128
   * - 8 to 12
     - 2^-5
     - 128
   * - 12 to 16
     - 2^-3
     - 32
   * - 16 to 32
     - 2^-1
     - 32
   * - 32 to 64
     - 1
     - 32

Segment widths are powers of two, so the index is a shift of x2 plus an offset. A 64-entry table
gives both for each whole part of x2.

Error budget
------------

The bound is a relative error of F below 2^-22 against float64 computed from the same descriptor
fields. A corrected count has the same relative error, since its product with the mantissa is exact.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Source
     - Bound
     - Share of 2^-22
   * - g interpolation, node rounding included
     - 2^-23.49
     - 0.356
   * - 2^f interpolation, node rounding included
     - 2^-25.05
     - 0.121
   * - x1 kept to 2^-32 (truncation, one's complement), times ln2
     - 2^-32.53
     - 0.001
   * - x2 kept to 2^-32, times g'/g at most ln2
     - 2^-32.53
     - 0.001
   * - e kept to 31 fraction bits
     - 2^-31
     - 0.002
   * - g kept to 32 fraction bits
     - 2^-32
     - 0.001
   * - Mantissa truncated to 32 bits
     - 2^-31
     - 0.002
   * - Total
     - 2^-23.05
     - 0.483

The interpolation products and the count products are exact. The float64 reference itself is good to
about 2^-50.

Range
-----

The bound holds when:

* ``R_SHIFT`` is at least 32 and R is at most 2^-32 half-lives per tick (half-lives of 9.5 s and
  longer),
* x2 is below 64 half-lives,
* F lies between 2^-97 and 2^159, so that the exponent does not saturate.

Every frame from 0 to 32 half-lives after ``T_REF``, with a length of 1 ms to 32 half-lives and a
half-life from 75 s to 78 h, meets all three, provided the frame starts within 2^48 ticks (174 h) of
``T_REF``. With a 78 h half-life that is 2.2 half-lives, so the 0 to 32 half-life range is met for
half-lives up to 5.4 h only. The frame length cap of
2^40 - 2^23 ticks is 32.6 half-lives at 75 s.

Outside that range the result is defined but not accurate:

* An exponent above 127 gives ``mant`` = 0xFFFF_FFFF and ``exp`` = 127. One below -128 gives
  ``mant`` = 0x8000_0000 and ``exp`` = -128. The same happens when the magnitude of x1 reaches 512.
* x2 at or above 64 is clamped to 64 - 2^-32, so g is taken as g(64) = 44.36.
* With ``R_SHIFT`` below 32, any nonzero product counts as out of range, so F saturates high for a
  frame after ``T_REF``, low for one before it, and x2 is clamped.

No status output flags these cases.

Verification
------------

``dv/decay/tb_cbd_decay.sv`` reads ``dv/tests/cases/decay_vectors.txt``, which
``dv/decay/gen_decay_vectors.py`` writes with NumPy float64 expectations. The vectors cover the
half-lives 75 s, 20 min, 109.77 min and 78 h, four random half-lives and one unnormalized
``R_MANT``. Frame starts are dense near ``T_REF``, on both sides of every whole half-life of x1,
random up to 32 half-lives, and before ``T_REF``. Lengths run from 1 ms to 32 half-lives, with
truncated frames of odd length down to one tick. Counts are 0, 1, 2^40 - 1 and random. Saturation
and the x2 clamp have their own vectors. The testbench checks every factor and every corrected count
against the bound in SystemVerilog ``real``, checks that ``o_corr`` is the exact product, resets the
unit in the middle of factors and counts and starts a new factor in the first cycle after reset, and
offers counts beside a start.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Verilator testbench, 1,318 factors and 3,954 counts
     - pass, worst error 2^-23.17 for F and for counts
   * - Resets in mid-operation, counts offered beside a start
     - 32 and 428, pass
   * - ``verilator --lint-only -Wall``
     - clean, no waivers
   * - Yosys ``read_slang``, ``synth -run begin:fine``, ``check -assert``
     - no latch, one ROM of 960 bits (the g segment map)
   * - Stock flow synthesis of the unit alone, ASAP7 slow corner, before placement
     - 16,474 cells, 534 flops, 1,801 um^2, worst setup slack 1,352 ps (table read)

Placement and routing have not been run for this unit, so the slack above has no wire delay.

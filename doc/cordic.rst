CORDIC
======

One iterative CORDIC (imb_cordic) serves imb_sync and imb_mod. It runs one
operation at a time in three modes: circular rotation, circular vectoring and
linear vectoring. Each operation takes a capture clock, a pre-scaling clock,
22 iterations of one clock each and two post-scaling clocks, so the result is
valid exactly ``CORDIC_LAT`` = 26 clocks after the request. The gain of the
circular modes is removed by one shift-add constant that the x and y results
share in consecutive clocks, so the block contains no multiplier.

Operations
----------

.. list-table::
   :header-rows: 1

   * - Mode
     - Inputs
     - ``o_x``
     - ``o_y``
     - ``o_z``
   * - ``CORDIC_ROT``
     - vector (x, y), angle z in turns
     - x cos z - y sin z
     - x sin z + y cos z
     - 0
   * - ``CORDIC_VEC``
     - vector (x, y)
     - magnitude of (x, y)
     - 0
     - atan2(y, x) in turns, in [-0.5, 0.5)
   * - ``CORDIC_LIN``
     - divisor x, dividend y
     - 0
     - 0
     - y / x

All inputs and outputs are Q12.20. Rotating (1.0, 0) gives cos z in ``o_x`` and
sin z in ``o_y``. You round them to Q2.16 yourself. In ``CORDIC_ROT`` only bits
19:0 of ``i_z`` are used, as a signed angle in turns that is already wrapped to
[-0.5, 0.5).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock and synchronous active-low reset
   * - ``i_start``
     - in
     - logic
     - frame strobe F, starts the slot clock count
   * - ``i_req``
     - in
     - logic
     - request, one clock, in the requester's own slot
   * - ``i_owner``
     - in
     - ``cordic_owner_e``
     - requesting unit
   * - ``i_mode``
     - in
     - ``cordic_mode_e``
     - operation
   * - ``i_x``, ``i_y``, ``i_z``
     - in
     - ``q_t``
     - operands, sampled with the request
   * - ``o_valid``
     - out
     - logic
     - result valid, one clock, ``CORDIC_LAT`` clocks after the request
   * - ``o_owner``
     - out
     - ``cordic_owner_e``
     - owner of the result
   * - ``o_x``, ``o_y``, ``o_z``
     - out
     - ``q_t``
     - results, held until the next result

Slots
-----

``CORDIC_SLOTS`` in imb_sched_pkg lists every slot as a start clock after F,
an owner and a mode. The clock in which ``i_start`` is asserted is F, and a
request for a slot with offset n is raised in clock F+n. A request is accepted
only when its clock, owner and mode match a slot. Any other request is dropped
and produces no result, and the assertion ``a_request_in_slot`` fails. Slots
must start at least ``CORDIC_LAT`` + 2 clocks apart, and elaboration stops
when they do not. The slot clock count stops at 511, so no slot can start
later. After a reset no request is accepted until the next ``i_start``, and
an operation in flight during the reset is abandoned with no result.

.. list-table::
   :header-rows: 1

   * - Row
     - Start
     - Owner
     - Mode
     - Use
   * - 0
     - F+10
     - mod
     - ``CORDIC_LIN``
     - reciprocal of Vp
   * - 1
     - F+38
     - mod
     - ``CORDIC_LIN``
     - reciprocal of Vn
   * - 2
     - F+100
     - sync
     - ``CORDIC_VEC``
     - magnitude and angle of v+dq
   * - 3
     - F+128
     - sync
     - ``CORDIC_VEC``
     - magnitude of v-dq
   * - 4
     - F+156
     - mod
     - ``CORDIC_VEC``
     - magnitude of the negative-sequence base vector of imb_cc
   * - 5
     - F+236
     - sync
     - ``CORDIC_ROT``
     - sin and cos of the Park angle for the next tick
   * - 6
     - F+264
     - sync
     - ``CORDIC_ROT``
     - sin and cos of the modulation angle for the next tick
   * - 7
     - F+292
     - mod
     - ``CORDIC_VEC``
     - magnitude and angle of the total voltage vector
   * - 8
     - F+320
     - mod
     - ``CORDIC_ROT``
     - VLIM rotated to the angle of the total (radial backstop)

The result of the last slot is valid at F+346, so a tick must last at least
347 clocks from F.

Internal formats
----------------

The x and y registers are 38 bits signed and z is 26 bits signed. In the
circular modes x and y hold the operand with 4 extra fraction bits
(``X = i_x * 16``), and z holds an angle in turns scaled by 2^24. Shifts
named ``>>`` below are arithmetic, so ``v >> i`` is ``floor(v / 2^i)``.
Every sum is exact in these widths for every input.

Pre-scaling
-----------

For ``CORDIC_ROT``, let ``a`` be bits 19:0 of ``i_z`` as a signed number.
Then:

* ``a >= 2^18``: ``X = -16 y``, ``Y = 16 x``, ``Z = 16 a - 2^22``.
* ``a < -2^18``: ``X = 16 y``, ``Y = -16 x``, ``Z = 16 a + 2^22``.
* otherwise ``X = 16 x``, ``Y = 16 y``, ``Z = 16 a``.

For ``CORDIC_VEC``, ``Z = 0`` and the vector is used unchanged when x is zero
or positive. When x is negative and y is zero or positive, ``X = 16 y``,
``Y = -16 x`` and ``Z = 2^22``. When both are negative, ``X = -16 y``,
``Y = 16 x`` and ``Z = -2^22``.

For ``CORDIC_LIN`` (x positive and y not zero, the other cases are given
below), let ``px`` be the position of the leading one of x, and ``py`` the
position of the leading one of y when y is positive or of ``~y`` (bitwise
inverse) when y is negative, with ``py = -1`` for y = -1. Then
``sx = 31 - px``, ``sy = 30 - py``, ``X = x * 2^sx``, ``Y = y * 2^sy`` and
``Z = 0``. X lies in [2^31, 2^32) and the magnitude of Y in [2^30, 2^31], so
the quotient Y / X lies inside the convergence range.

Iterations
----------

For i = 0 to 21, with ``d = +1`` or ``d = -1``:

* ``CORDIC_ROT``: ``d = +1`` when ``Z >= 0``.
* ``CORDIC_VEC`` and ``CORDIC_LIN``: ``d = +1`` when ``Y < 0``.

The circular modes compute, all from the values before the iteration:

* ``X' = X - d * (Y >> i)``
* ``Y' = Y + d * (X >> i)``
* ``Z' = Z - d * ATAN[i]``

``CORDIC_LIN`` keeps X and computes ``Y' = Y + d * (X >> i)`` and
``Z' = Z - d * 2^(24 - i)``. The arctangent table holds
``round(atan(2^-i) / (2 pi) * 2^24)``:

.. list-table::
   :header-rows: 1

   * - i
     - ATAN[i]
     - i
     - ATAN[i]
   * - 0
     - 2097152
     - 11
     - 1304
   * - 1
     - 1238021
     - 12
     - 652
   * - 2
     - 654136
     - 13
     - 326
   * - 3
     - 332050
     - 14
     - 163
   * - 4
     - 166669
     - 15
     - 81
   * - 5
     - 83416
     - 16
     - 41
   * - 6
     - 41718
     - 17
     - 20
   * - 7
     - 20860
     - 18
     - 10
   * - 8
     - 10430
     - 19
     - 5
   * - 9
     - 5215
     - 20
     - 3
   * - 10
     - 2608
     - 21
     - 1

Post-scaling
------------

Let X, Y and Z be the values after iteration 21, and ``sat32`` saturation to
the 32-bit range.

The gain of 22 circular iterations is removed by ``G(v) = sat32(floor((v *
K + 2^27) / 2^28))`` with ``K = 10188014``, which is round(0.6072529350 *
2^24). The hardware forms ``v * K`` as
``2^23 + 2^21 - 2^18 - 2^15 - 2^12 + 2^10 + 2^8 - 2^4 - 2^1`` times v, and
the result is the same exact product.

* ``CORDIC_ROT``: ``o_x = G(X)``, ``o_y = G(Y)``, ``o_z = 0``.
* ``CORDIC_VEC``: ``o_x = G(X)``, ``o_y = 0``, and ``o_z`` is
  ``floor((Z + 8) / 16)`` reduced to its bits 19:0 and sign-extended from
  bit 19, so an angle that rounds to +0.5 turn comes out as -0.5.
* ``CORDIC_LIN``: ``o_x = o_y = 0``. With ``k = sx - sy - 4``, ``o_z`` is
  ``sat32(Z * 2^k)`` for k of 0 or more and
  ``sat32(floor((Z + 2^(-k-1)) / 2^-k))`` for negative k.

The special cases of ``CORDIC_LIN`` skip the iterations' result but keep the
latency:

.. list-table::
   :header-rows: 1

   * - Operands
     - ``o_z``
   * - y = 0, any x
     - 0
   * - x zero or negative, y positive
     - 0x7FFF_FFFF
   * - x zero or negative, y negative
     - 0x8000_0000

Accuracy
--------

The CORDIC testbench compares every result with a floating-point reference.
The bounds below are in Q12.20 LSBs, with V the magnitude of the input
vector and Q the magnitude of the exact quotient, both in LSBs. Results whose
exact value is outside the 32-bit range are compared after saturation.

.. list-table::
   :header-rows: 1

   * - Result
     - Error bound
   * - rotation, each of ``o_x`` and ``o_y``
     - 2 + 2e-6 V
   * - magnitude
     - 1.25 + 2e-7 V
   * - angle
     - 1 + 65536 / V
   * - quotient
     - 0.5 + 2e-6 Q

The constant part of the magnitude bound is 1.25 rather than 1 because on
a vector of a few hundred LSBs the truncated iterations add up to more than
one rounding step.

For the DC-link reciprocals (x from 0.3 to 2 pu, y = 1.0) the quotient error
is at most 4 LSBs. The angle of a vector below about 0.05 pu carries a larger
error, because the 4 guard bits no longer cover the truncation of the
iterations.

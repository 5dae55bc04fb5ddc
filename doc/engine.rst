Multiply-accumulate engine
==========================

Each of imb_sync, imb_cc and imb_mod (and later imb_outer) owns one engine.
The engine is a three-stage pipelined 32x18 multiply-accumulate that steps
through its unit's schedule table once per control tick. Every step runs on
every tick, so the cycle count never depends on the data. Conditions act only
through predicated write-back.

Timing
------

The unit starts its engine with the frame strobe F. Step ``k`` reads its
operands in clock F+1+k, multiplies in clock F+2+k and accumulates and writes
back in clock F+3+k. A register written by step ``k`` can therefore be read
by step ``k+3`` or later. Flags written by step ``k`` can predicate step
``k+1`` or later. All engines start on the same strobe, so step numbers of
different units can be compared directly: a result that step ``k`` of one
unit writes can be read by step ``k+3`` or later of another unit.

The engine signals completion one clock after the write-back of its last
step. An elaboration-time check rejects a table in which a step reads a
register earlier than three steps after the step that last wrote it in the
same tick.

Step format
-----------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``mac``
     - 1 issues a product. 0 is a bubble: no accumulator change, no write, no flag.
   * - ``start``
     - 1 loads the accumulator with the product, 0 adds the product to it.
   * - ``a_src``, ``a_idx``
     - A operand: ``A_REG`` register file entry, ``A_EXT`` unit input (frame word, another unit's result, CORDIC result), ``A_COEF`` full 32-bit word of the active coefficient bank, ``A_ONE`` the constant 1.0 (``0x0010_0000``).
   * - ``b_src``, ``b_idx``, ``b_imm``
     - B operand: ``B_IMM`` the 18-bit immediate, ``B_COEF`` bits 17:0 of a bank word, ``B_REG`` a register rounded to Q3.14, ``B_EXT`` an 18-bit unit input (sin and cos in Q2.16, the frame normalisation mantissa).
   * - ``shift``, ``shift_ext``
     - Right shift of the product. ``shift_ext`` takes it from the unit instead (the frame normalisation shift).
   * - ``wb``, ``wb_idx``
     - Write the result to register ``wb_idx``.
   * - ``lim``
     - Limit pair index for the clamp. 0 means no clamp.
   * - ``pred_en``, ``pred_pol``, ``pred_idx``
     - With ``pred_en`` set, the write happens only when condition ``pred_idx`` equals ``pred_pol``. Conditions 0 to 7 are the engine flags, 8 to 15 the unit's condition inputs 0 to 7.
   * - ``flag_mode``, ``flag_idx``
     - ``FL_CLAMP`` stores whether the clamp changed the value, ``FL_SIGN`` stores the sign bit of the clamped result, in flag ``flag_idx``.

Arithmetic
----------

All values are two's complement. With A the 32-bit operand, B the 18-bit
operand and s the shift, one step computes:

#. ``P = A * B``, exact, 50 bits.
#. ``R = P`` for s = 0, otherwise ``R = floor((P + 2^(s-1)) / 2^s)``. This is
   round half up (ties go towards plus infinity).
#. ``R`` is saturated to the 36-bit accumulator range.
#. ``S = R`` when ``start`` is set, otherwise ``S = ACC + R``. ``S`` is
   saturated to 36 bits and becomes the new ``ACC``. The accumulator keeps its
   value between steps and between ticks.
#. ``W`` is ``S`` saturated to 32 bits.
#. With a limit pair ``(LO, HI)`` selected, ``V = HI`` if ``W > HI``,
   ``V = LO`` if ``W < LO``, else ``V = W``. Without one, ``V = W``. The clamp
   flag is ``V != W``.
#. ``V`` is written to register ``wb_idx`` when ``wb`` is set and the
   predicate holds. The flag selected by ``flag_mode`` is updated whether or
   not the write happens.

``B_REG`` turns register value X into ``floor((X + 2^13) / 2^14)`` saturated
to 18 bits. The A operand of a bank word is the whole 32-bit word. The B
operand of a bank word is its bits 17:0 as a signed number.

Register file and flags
-----------------------

The register file holds 64 entries of 32 bits. Reset loads each entry with the
reset value its unit's table gives, and clears the accumulator and all eight
flags. Registers, flags and the accumulator hold their values from one tick
to the next, which is how integrators and filter states are kept.

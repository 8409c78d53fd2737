Shared divider
==============

Every division of acquisition and tracking goes through one pipelined
divider, ``mcf_divider``. It accepts one request in every cycle, with no
ready signal, and returns each result a fixed number of cycles later
together with the request's tag. The fine estimator uses the tag to tell
its requests apart and to carry along whatever it needs at the result.

The divider is unsigned. Everything the estimator divides is a magnitude
or a sum of magnitudes (bin magnitudes, their squares, products and pilot
weight sums), and the sign of a weighted offset is known before the
division. The requester strips that sign and can carry it in the tag, which
keeps sign rules out of the saturation and zero-denominator cases.

Operation
---------

A request gives a numerator N and a denominator D. The result is the
unsigned fixed-point quotient

   q = floor(N x 2^FRACTION_W / D)

with ``INTEGER_W`` integer bits and ``FRACTION_W`` fraction bits, so its
value is q / 2^FRACTION_W. At the default widths a ratio of 3,000,000 to
4,000,000 gives q = 3,145,728 (0x300000), which is 0.75.

We develop the quotient bits most significant first with a restoring
radix-2 recurrence, one bit per pipeline stage. The part of the scaled
numerator above the quotient bits is N >> INTEGER_W. It must be smaller than
D, or the quotient would need more than INTEGER_W + FRACTION_W bits. That
comparison is the saturation test, and it runs beside the first step. In
each step the remainder is doubled, the next bit of the scaled numerator is
brought in (the low INTEGER_W bits of N, then zeros), and D is subtracted
if the difference is not negative. The outcome is the next quotient bit.
The remainder always stays below D, so a step is one subtraction of
DENOMINATOR_W + 2 bits and a multiplexer.

The pipeline holds these registers.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Register
     - Count
     - Content
   * - Input
     - 1
     - Operands and tag, loaded only when ``s_valid`` is high, so an idle
       divider stops toggling once its last request has left.
   * - Step (``mcf_divider_stage``)
     - INTEGER_W + FRACTION_W
     - Remainder, numerator bits still to come and quotient bits so far,
       denominator, tag and flags. The first step also holds the saturation
       and zero-denominator flags.
   * - Output
     - 1
     - Quotient with saturation applied, flags and tag.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Parameter
     - Default
     - Meaning
   * - ``NUMERATOR_W``
     - 40
     - Numerator width.
   * - ``DENOMINATOR_W``
     - 40
     - Denominator width.
   * - ``INTEGER_W``
     - 2
     - Integer bits of the quotient, 0 to NUMERATOR_W - 1.
   * - ``FRACTION_W``
     - 22
     - Fraction bits of the quotient, at least 1. INTEGER_W + FRACTION_W
       must be at least 2.
   * - ``TAG_W``
     - 8
     - Tag width.

The defaults cover quotients up to just under 4, which is enough for a
neighbor-to-peak ratio to show a neighbor above its peak. Fraction bits
cost one stage each.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 8 25 42

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``s_valid``
     - in
     - 1
     - A request in this cycle. It is always accepted.
   * - ``s_numerator``
     - in
     - NUMERATOR_W
     - N, unsigned.
   * - ``s_denominator``
     - in
     - DENOMINATOR_W
     - D, unsigned.
   * - ``s_tag``
     - in
     - TAG_W
     - Returned unchanged with the result.
   * - ``m_valid``
     - out
     - 1
     - A result in this cycle, for one cycle.
   * - ``m_quotient``
     - out
     - INTEGER_W + FRACTION_W
     - q, or all ones when saturated.
   * - ``m_saturated``
     - out
     - 1
     - The quotient did not fit, or D was zero.
   * - ``m_zero_denominator``
     - out
     - 1
     - D was zero.
   * - ``m_tag``
     - out
     - TAG_W
     - The request's tag.

Timing and reset
----------------

A request presented in cycle t is on the outputs in cycle t + LATENCY,
where LATENCY = INTEGER_W + FRACTION_W + 2, which is 26 cycles at the
default widths. Results leave in request order, one per request, and the
divider never holds a request back. Every output is driven straight from a
flop, and the only logic behind the inputs is the input register's load
enable.

Reset clears the valid bits of every pipeline register and nothing else.
A request is lost if ``rst_n`` is low in any of the cycles t to
t + LATENCY - 1, and no result appears that was not requested. Operands and
tags need no reset.

Special cases
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 25 15 15 15

   * - Case
     - ``m_quotient``
     - ``m_saturated``
     - ``m_zero_denominator``
     - Example (defaults)
   * - N < D x 2^INTEGER_W
     - floor(N x 2^FRACTION_W / D)
     - 0
     - 0
     - 1 / 3 gives 1,398,101
   * - N >= D x 2^INTEGER_W, D > 0
     - all ones
     - 1
     - 0
     - 12 / 3 gives 0xFFFFFF
   * - D = 0, any N
     - all ones
     - 1
     - 1
     - 5 / 0 gives 0xFFFFFF

Note that a saturated result is not the nearest value. A requester that
must tell "just under 2^INTEGER_W" from "too large" has to look at
``m_saturated``.

Cost
----

At the default widths the divider synthesizes to about 11,700 ASAP7 cells
(1,930 um^2), of which about 2,500 are flops. The worst register-to-register
path of a step is about 0.9 ns at the slow corner before placement, against
the 2.034 ns period.

Verification
------------

The bound checker ``mcf_divider_checker`` keeps its own copy of the
requests in flight and asserts that every request gives exactly one result
LATENCY cycles later, that no other result appears, that the tag comes back,
that both flags are right, and that an unsaturated quotient q meets
q x D <= N x 2^FRACTION_W < (q + 1) x D. The unit testbench compares every
result with Python integer arithmetic, at the default widths and at a narrow
set (24-bit numerator, 16-bit denominator, no integer bits, 20 fraction
bits, 3-bit tag). It runs edge operands, quotients next to one, next to the
saturation limit and next to a quotient step, long random streams with and
without gaps, and resets in mid-stream.

Acquisition arithmetic
======================

An acquisition pilot carries P tones at the host's positions p_i with null
carriers between them. We find its offset in two steps. The coarse search
correlates the magnitudes of the plain spectrum with the pilot pattern and
gives the integer shift d. The fine search takes each pilot's windowed peak
bin and its two neighbors, turns each neighbor-to-peak ratio into a
fractional offset delta through the inverse window function, combines the
pilots and picks one side. The method follows the reference paper on OFDM
frequency-offset estimation with Rife and Vincent class-I windows
(Section III-A, Initial Frequency Acquisition, and Section III-C, Algorithm
Implementation). We derived every formula below for our own conventions, and
``dv/tests/units/inverse/test_unit_inverse.py`` checks each one against
direct DFTs of windowed tones.

Conventions
-----------

Offsets are in bins of the Q-grid. At Q = 1 that is the N-point DFT and one
bin is one subcarrier spacing. At Q = 2 it is the 2N-point DFT of the
zero-padded symbol and one bin is half a spacing. A tone at nu spacings sits
at Q-grid position Q nu = p + delta, with p an integer bin and delta in
[-1/2, 1/2].

The window of order M is w[n] = sum over m = 0..M of (-1)^m a_m cos(2 pi m n / N)
with a_0 = 1 and a_m = 2 C(2M, M-m) / C(2M, M). It is applied in the frequency
domain with the taps c_0 = 1 and c_(+-m) = (-1)^m a_m / 2, which sit m bins
apart at Q = 1 and 2m bins apart at Q = 2, because cos(2 pi m n / N) is a
shift of 2m bins on the 2N grid:

.. code-block:: text

   Y_Q(k) = sum over m = -M..M of c_m X_Q(k + Q m)      (indices modulo QN)

Windowed spectrum of a tone
---------------------------

Let D(u) = sum over n < N of exp(j 2 pi u n / N), the plain kernel at u
spacings from the tone. The taps shift it by whole spacings, and the phase
of D(u - m) differs from that of D(u) only by exp(j pi m / N) (the sign of
sin(pi (u - m)) cancels against exp(-j pi m)). So for a tone of amplitude A,
bin k of the Q-grid at u = (Q nu - k) / Q spacings from it has

.. code-block:: text

   |Y_Q(k)| = A |sin(pi u)| |sum over m of c_m exp(j pi m / N) / sin(pi (u - m) / N)|

For large N the sum becomes (N / pi) sum c_m / (u - m), and its partial
fractions collapse into one product, because c_m is exactly the residue of
the product at u = m:

.. math::

   |Y_Q(k)| \approx A N |W_M(u)|, \qquad
   W_M(u) = \frac{(M!)^2 \sin(\pi u)}{\pi u \prod_{m=1}^{M} (m^2 - u^2)}
          = \sum_{m=-M}^{M} |c_m| \, \mathrm{sinc}(u - m)

with ``sinc(x) = sin(pi x) / (pi x)``, ``|c_0| = 1`` and ``|c_m| = a_m / 2``. W_M is the
window's DTFT over N, and the Q-grid samples it every 1/Q spacing. For the
peak bin and its neighbors, u = (delta - s) / Q with s = 0, +1, -1. The large-N
form stays within 1.2e-5 of the exact magnitude (relative to the peak) at
N = 256 and within 2e-7 at N = 2,048, for every order and both values of Q.
The residual is largest for the rectangular window. W_M vanishes at every
integer u beyond M, so the main lobe is M + 1 spacings wide on each side.

Neighbor-to-peak ratio
----------------------

We define the upper ratio ``r+ = |Y(p + 1)| / |Y(p)|`` and the lower ratio
``r- = |Y(p - 1)| / |Y(p)|``. Because W_M is even, ``r-(delta) = r+(-delta)``,
so everything below is written for ``r = r+``.

At Q = 1 the sine factors of peak and neighbor are equal in magnitude, and
the two products telescope:

.. math::

   r(\delta) = \frac{M + \delta}{M + 1 - \delta} \quad (M \ge 1), \qquad
   r(\delta) = \frac{|\delta|}{1 - \delta} \quad (M = 0)

For example the Hanning window (M = 1) at delta = 0.2 gives r = 1.2 / 1.8 =
0.667, and the table variable below is t = 1.5 x 0.333 / 1.667 = 0.3, so
delta = 1/2 - t = 0.2 again. The rectangular ratio folds at delta = 0, so one side alone can tell
only ``|delta|`` on its own half.

At Q = 2 the neighbor's sine is cos(pi delta / 2) where the peak's is
sin(pi delta / 2), and that factor stays:

.. math::

   r(\delta) = \left|\cot\frac{\pi\delta}{2}\right|
      \frac{|\delta| \prod_{m=1}^{M} (4m^2 - \delta^2)}
           {|1 - \delta| \prod_{m=1}^{M} (2m + 1 - \delta)(2m - 1 + \delta)}

with the limit 2 / pi times the products at delta = 0. The ends of the range
are r(-1/2) = (4M + 1) / (4M + 3) and r(1/2) = 1 at Q = 2, and
r(-1/2) = (2M - 1) / (2M + 3) at Q = 1 for M >= 1.

Inverse function and table variable
-----------------------------------

We do not tabulate over r. Every side works with

.. math::

   t = K_{M,Q} \, \frac{1 - r}{1 + r}
     = K_{M,Q} \, \frac{|Y(p)| - |Y(p \pm 1)|}{|Y(p)| + |Y(p \pm 1)|},
   \qquad K_{M,Q} = \frac{(2M + 1) Q^2}{2}

so K is 1/2, 3/2, 5/2, 7/2, 9/2 at Q = 1 and 2, 6, 10, 14, 18 at Q = 2. We
chose t for three reasons:

* The divider forms ``(|Y(p)| - |Y(p+-1)|) / (|Y(p)| + |Y(p+-1)|)``, whose
  quotient lies in [0, 1] whenever the peak is the largest bin, so it cannot
  overflow and a zero denominator means an empty pilot.
* At Q = 1 the inverse becomes exactly linear and the same for every order:
  delta = 1/2 - t. The Q = 1 closed form is therefore one subtraction.
* K maps delta = 1/2 to t = 0 and delta = -1/2 to t = 1 for every order and
  Q (except the rectangular window at Q = 1, see below), so one grid of 21
  points at t = j / 20 covers exactly the useful range of every table.

On [0, 1], t falls strictly as delta rises from -1/2 to 1/2 for every order
at both Q, so the inverse delta(t) exists and is smooth. The test checks
this on 1,001 points per table. The rectangular window at Q = 1 is the
exception. Its upper side is monotone only for delta in [0, 1/2], where
t = 1/2 - delta runs from 1/2 to 0, and a tone with delta < 0 folds onto
the same t and reads as ``|delta| / (1 + 2 |delta|)``. Side selection removes that
estimate. Noise can push t outside [0, 1] (a neighbor above its peak, for
example), and t is then clamped to [0, 1] before the look-up.

At Q = 2 the one-neighbor ratio has no elementary inverse for any order,
the Hanning window included, because of the cotangent above. Its inverse
comes from the table, except for Hanning, where the block uses the
two-neighbor closed form at the end of this section. Each table holds delta(t_j) for t_j = j / 20, j = 0..20, found by
bisection on the large-N ratio, and the estimate is

.. code-block:: text

   j     = min(floor(20 t), 19)
   f     = 20 t - j
   delta = T[j] + f (T[j+1] - T[j])

The largest error of this interpolation over the domain, with the 18-bit
storage included, is given below in Q-grid bins (at Q = 2 half of it in
spacings).

.. list-table::
   :header-rows: 1

   * - Order
     - Q = 1
     - Q = 2
     - Q = 2, 21 points even in r instead
   * - 0
     - 3.1e-6 (on [0, 1/2])
     - 1.9e-4
     - 1.7e-4
   * - 1
     - 3.1e-6
     - 4.2e-5
     - 7.9e-5
   * - 2
     - 3.1e-6
     - 1.9e-5
     - 5.2e-5
   * - 3
     - 3.1e-6
     - 1.1e-5
     - 3.9e-5
   * - 4
     - 3.1e-6
     - 7.7e-6
     - 3.1e-5

At Q = 1 only the storage rounding is left. At Q = 2 the t grid beats a grid
in r by two to four times for orders 1 to 4. The test allows 1e-5 at Q = 1
and 2.0e-4, 5e-5, 2.2e-5, 1.4e-5 and 1e-5 for orders 0 to 4 at Q = 2. On direct
DFTs of windowed tones at N = 256 and 2,048, both sides stay within these
limits plus 1e-5. All of this is far below the noise of a 30 dB pilot
(about 1e-2 bins RMS in the combining test).

``rtl/mcf_inverse_table.v`` is written by ``scripts/gen_inverse_table.py``
and holds all ten tables, so one datapath serves every order and Q. The
Q = 1 entries are the closed form sampled (T[j] = 1/2 - j/20, rounded to
the stored format), and the estimator can equally compute them.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``clk``
     - 1
     - Clock. The output is registered, one cycle after the inputs.
   * - ``order``
     - 3
     - Window order, 0 to 4. Orders 5 to 7 read 0.
   * - ``doubled``
     - 1
     - 0 for Q = 1, 1 for Q = 2.
   * - ``point``
     - 5
     - Grid index j, 0 to 20. Indices 21 to 31 read 0.
   * - ``value``
     - 18
     - delta(t_j) in Q-grid bins, signed, 17 fraction bits (65,536 is 1/2).

As an example, Hanning at Q = 2 with delta = 0.3 has r = 0.9370 and
t = 6 x 0.0630 / 1.9370 = 0.1952, which falls between points 3 and 4 of its
table. The interpolation returns 0.300003.

A closed form at Q = 2 does exist for the ratio of the two neighbors. With
``R = |Y(p + 1)|`` and ``L = |Y(p - 1)|``, the cotangents cancel and the products
telescope to L / R = (2M + 1 - delta) / (2M + 1 + delta), so

.. math::

   \delta = (2M + 1) \frac{R - L}{R + L}, \qquad \text{Hanning: } \delta = 3 \frac{R - L}{R + L}

This is exact in the large-N limit and within 2e-5 of direct DFTs at
N = 256. It uses both neighbors at once, so it replaces side selection
rather than feeding it, and each pilot costs one division instead of two.
The block uses it for the Hanning window at Q = 2, and the table with side
selection for every other order and for Hanning at Q = 1. Both paths feed
the same pilot weights. In the combining test at 30 dB (Hanning, Q = 2) it
gives 0.0138 bins RMS against 0.0135 for the table with side selection.

Combining over pilots
---------------------

Each pilot i gives an upper estimate ``delta_i+ = delta(t_i+)`` and a lower
estimate ``delta_i- = -delta(t_i-)``. With negligible leakage between pilots,
the peak and neighbor magnitudes are ``|H_i| N W_M(delta / Q)`` and
``|H_i| N W_M((delta - 1) / Q)`` plus the in-phase parts e_0 and e_1 of the
windowed noise, each of variance ``sigma^2 (sum of w[n]^2) / 2``. To first order

.. code-block:: text

   dt_i = 2K (|Y(p+-1)| e_0 - |Y(p)| e_1) / (|Y(p)| + |Y(p+-1)|)^2

Both magnitudes scale with ``|H_i|``, so ``var(delta_i) = sigma^2 v(delta) / |H_i|^2``,
where v depends on the window, Q, the side and delta, but not on the pilot.
The weights that minimize the variance of sum lambda_i delta_i under
``sum lambda_i = 1`` are proportional to ``1 / var(delta_i)``, that is to ``|H_i|^2``. The
channel is not known during acquisition. At high SNR,
``|Y_i(p_i)| = |H_i| N W_M(delta / Q)`` to first order, and the common factor
cancels in the normalization, which gives the rule we use:

.. math::

   \lambda_i = \frac{|Y_i(p_i)|^2}{\sum_{j=1}^{P} |Y_j(p_j)|^2}, \qquad
   \hat\delta_\pm = \sum_{i=1}^{P} \lambda_i \, \delta_{i\pm}

Both sides use the same weights, taken from the windowed peak bins. The
combined variance is ``sigma^2 v(delta) / sum |H_j|^2``, so it depends on the
total pilot energy only. In hardware the two numerators
``sum |Y_i(p_i)|^2 delta_i+-`` and the denominator ``sum |Y_i(p_i)|^2`` are
accumulated, and each side costs one more division.

The test draws eight pilots with amplitudes uniform in [0.25, 1.5] at 30 dB
per pilot (600 trials each). The squared-magnitude weights give 0.0081
against 0.0115 bins RMS for equal weights (Hanning, Q = 1) and 0.0135
against 0.0194 (Hanning, Q = 2). For orders 1 and 3 the measured variance
ratio is within 11 % of the predicted mean(1 / sum A^2) over
mean(sum A^-2 / P^2). The rectangular window leaks between pilots, which
the prediction leaves out, but the weights help there too.

Choosing a side
---------------

The upper neighbor grows as the tone moves toward it, so v+(delta) falls as
delta rises and v-(delta) = v+(-delta). The upper side is the better one for
delta > 0 and the lower side for delta < 0. We take the sign from both
combined estimates together:

.. math::

   \hat\delta = \begin{cases} \hat\delta_+ & \text{if } \hat\delta_+ + \hat\delta_- \ge 0 \\
                              \hat\delta_- & \text{otherwise} \end{cases}

Near delta = 0, where the sign is least certain, both sides are equally
good, so a wrong choice costs little. The rule also handles the folded
rectangular side. For delta < 0 at Q = 1 the upper side reads
``|delta| / (1 + 2 |delta|)`` while the lower side reads delta, and their sum is
negative. In the combining test the selected estimate beats either side
alone for every order and Q tried, for example 0.0081 against 0.0124 and
0.0122 bins RMS for Hanning at Q = 1.

Coarse search and split test
----------------------------

The coarse search works on the plain spectrum in the buffer, without the
window. For each shift d it sums the magnitudes at the shifted pilot
positions:

.. math::

   C(d) = \sum_{i=1}^{P} |X_Q((Q p_i + d) \;\mathrm{mod}\; QN)|

The peak shift d* is where C is largest, over -D to D at Q = 1 and -2D - 1
to 2D + 1 at Q = 2, and C is also formed one shift beyond each end for the
neighbor tests. With pseudorandom spacing, C is large only at the true
shift, because any other shift puts most pilot positions on null carriers.

At Q = 1 the peak is split when

.. code-block:: text

   max(C(d* - 1), C(d* + 1)) > eta C(d*)

with eta the split threshold. Without noise and with pilots far apart, the
neighbor on the tone's side holds ``|delta| / (1 - |delta|)`` of the peak (the
rectangular ratio above), so the test fires for ``|delta| > eta / (1 + eta)``.
With eta = 0.6 that is ``|delta| > 0.375``. Leakage of the other pilots through
the rectangular side lobes moves the ratio by less than 0.08 with the test's
17-pilot pattern at N = 256. A split peak leads to the odd-half pass and a
second search on the 2N grid, where the tone always lands within a quarter
spacing of a bin. The Q = 2 range reaches one bin past 2D, so a tone up to
half a spacing beyond D still finds its own bin instead of being clamped
to the edge.

The detection threshold is a peak-to-mean ratio and is applied after the
split test, at the final Q. At Q = 1 a pilot half a spacing off spreads its
energy over two shifts, and its ratio falls to about 3.5 at 30 dB for the
17-pilot pattern, where the same pilot at Q = 2 gives at least 5.8. Noise
alone stays under 1.6, so a threshold of 3 to 4 separates the two with
margin once it is applied at Q = 2.

The one-neighbor split test is not applied at Q = 2, because there the
tone's own side neighbor can equal the peak (at delta = 1/2 both sit at
sinc(1/4) = 0.900 of the tone). A single tone never lifts both neighbors
above sinc(1/2) = 2/pi = 0.64, which it reaches when it sits exactly on a
bin. So at Q = 2 the attempt fails as split only when both neighbors exceed
3/4 of the peak, which takes two tones or strong interference within a
spacing of each other.

Split threshold for Hanning
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For the Hanning window we set eta = 0.6 (SPLIT = 0x999A), so the odd pass
runs for residuals beyond about 0.375. Three things fix the value. The
figures come from the acquisition model in double precision with 16 pilots
at least 7 bins apart, N = 256, D = 8 and 30 dB per pilot, 400 draws per
residual. ``python3 scripts/split_threshold.py`` repeats the draws from a
fixed seed and prints the table below.

* Accuracy. The Q = 2 closed form is within about 10 % of the Q = 1
  inverse at every residual and better near 0, so splitting more often
  costs little accuracy. At Q = 1 the estimate loses only
  within about 0.02 of +-1/2, where the table's end at 1/2 cuts the noise
  on one side (see the table below). Every residual of 0.48 or more must
  therefore split. Its noiseless ratio is 0.48 / 0.52 = 0.923, noise and
  leakage of the other pilots moved it by at most 0.04 in the draws and by
  less than 0.08 by the bound above, so eta must stay below 0.84.
* Detection. DETECT is applied at the final Q, so a pilot that stays at
  Q = 1 must clear it there, and its peak-to-mean ratio falls as the
  residual grows. With the ratio moved down by 0.08, eta = 0.6 keeps
  residuals up to 0.41 at Q = 1, where the peak-to-mean ratio was 3.7 on
  average and never under 3.2. That clears a DETECT of 3, the low end of
  the range given above. With eta = 0.75, residuals up to 0.46 stay at
  Q = 1, and their ratio went down to 2.95.
* Cost. A split attempt takes one more N/2-cycle analysis pass and holds
  its buffer that much longer. With residuals spread evenly, a share of
  1 - 2 eta / (1 + eta) of the attempts split, which is 25 % at eta = 0.6
  and 33 % at eta = 0.5.

A DETECT of 4 would need eta near 0.35 by the same argument, and almost
half of the attempts would split, so we keep eta = 0.6 with DETECT at most 3
instead.

.. list-table::
   :header-rows: 1

   * - Residual
     - Q = 1 RMS (spacings)
     - Q = 2 RMS (spacings)
     - Q = 1 peak-to-mean, mean and lowest
   * - 0.40
     - 0.0049
     - 0.0048
     - 3.80, 3.30
   * - 0.44
     - 0.0050
     - 0.0050
     - 3.51, 3.13
   * - 0.48
     - 0.0047
     - 0.0050
     - 3.26, 2.87
   * - 0.49
     - 0.0056
     - 0.0049
     - 3.19, 2.77
   * - 0.50
     - 0.0098
     - 0.0046
     - 3.13, 2.69

Final offset
------------

The offset is (d + delta) / Q spacings. The NCO adds, modulo 2^32,

.. math::

   F = 2^{32} \, \frac{d + \hat\delta}{Q N}

to the frequency of the pilot's descriptor. With N = 256 x 2^c and delta held
with 17 fraction bits (delta_f), this is a shift and needs no rounding:

.. code-block:: text

   F = (d x 2^17 + delta_f) << (7 - c - (Q - 1))

For example N = 256, Q = 2, d = 7 and delta = 0.25 give 3.625 spacings and
F = 950,272 << 6 = 60,817,408 (0x03A00000). The test derotates pilot symbols
at offsets from -7.3 to 5.17 spacings with the word it computes this way and
finds the remaining offset below 1e-3 spacings.

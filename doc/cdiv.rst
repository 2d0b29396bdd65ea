Matrix inversion (rk_cdiv)
==========================

rk_cdiv contains two identical engines. Each engine takes one 2x2 complex channel matrix H = [a b; c d] per cycle and returns W = H^-1 = [d -b; -c a] / det with det = ad - bc. The engines are fully pipelined, so both can run back to back at one matrix per cycle for any number of bins. Each result leaves exactly 24 cycles after its matrix, with the bin identifier that came in with it. There is no divide operator. The reciprocal of the determinant is formed by leading-one normalization, a Newton-Raphson reciprocal (rk_recip) and a post-scale by the exponent difference, as described in "Complex Division Based on Newton Raphson Method", section 5. This keeps the textbook overflow of the modulus out of the datapath, because the modulus is only ever formed from a normalized mantissa.

The ports are listed in ``doc/units.rst``. Engine ``e`` uses ``s_valid[e]``, ``s_id[8e+7:8e]``, and the entries a, b, c and d in elements ``4e`` to ``4e+3`` of ``s_re`` and ``s_im``. The outputs use the same packing. Only the valid pipeline is reset. rk_cdiv does not depend on ``LANE_SAMPLES`` or ``BLOCK_BEATS``.

Formats
-------

Every entry of H and of W is a signed 14-bit word with 12 fraction bits, the format of the equalizer weights. This format is kept for the output because rk_upd writes W, or a fraction of it, straight into the weight bank. An inverse that does not fit this range cannot be used as a weight, so it is flagged instead of being returned in a wider format.

In the steps below every word is an integer. ``round(v, n)`` is ``floor((v + 2^(n-1)) / 2^n)`` (round half up) and ``sat14(v)`` clamps to -8192 to 8191. ``floor`` of a negative value rounds towards minus infinity, as an arithmetic shift does.

Arithmetic of one engine
------------------------

.. list-table::
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - Determinant
     - ``D_re = (a_re d_re - a_im d_im) - (b_re c_re - b_im c_im)`` and ``D_im = (a_re d_im + a_im d_re) - (b_re c_im + b_im c_re)``, exact
     - 30 bits signed each, 24 fraction bits
   * - Leading one
     - ``t(v)`` is the highest bit ``i`` from 0 to 28 with ``v[i] != v[i+1]``, or -1 if there is none. ``h = max(t(D_re), t(D_im))``. The det is singular when ``h < 18``. Otherwise ``s = 28 - h``.
     - ``s`` from 0 to 10
   * - Prescale
     - ``m = sat14(round(D * 2^s, 16))`` per component
     - 14 bits signed, larger component between 4096 and 8192 in magnitude
   * - Modulus
     - ``p = m_re^2 + m_im^2``
     - 28 bits unsigned, 2^24 to 2^27
   * - Modulus normalization
     - ``k`` is the position of the leading one of ``p`` minus 24, ``x = floor(p / 2^(11+k))``
     - ``k`` from 0 to 3, ``x`` 14 bits unsigned with bit 13 set
   * - Reciprocal
     - ``y = recip(x)``, see below
     - 14 bits unsigned, ``y`` within 1 of ``2^27 / x``
   * - Reciprocal of det
     - ``j = floor(k / 2)``, ``z_re = sat14(round(m_re y, 14 + j))``, ``z_im = sat14(round(-m_im y, 14 + j))``
     - 14 bits signed, magnitude below 5800
   * - Adjugate
     - ``w11 = d z``, ``w12 = b (-z)``, ``w21 = c (-z)``, ``w22 = a z``, where ``-z`` negates both 14-bit components exactly and each complex product is exact
     - 29 bits signed per component
   * - Post-scale
     - ``F = 16 + k - j - s``, every component ``sat14(round(w, F))``
     - 14 bits signed, 12 fraction bits, ``F`` from 6 to 18

The real value of det is ``D / 2^24``, which is close to ``m * 2^(-8-s)``. Taking ``1/m = conj(m) / p`` and ``1/p`` from the reciprocal gives ``1/det = conj(m) y 2^(s-k-30)``. The shift by ``j`` keeps ``z`` within the 14-bit range for every ``k``, and ``F`` carries the rest of the exponent into the single rounding of each output word.

Singular and saturated results
------------------------------

A det whose components both lie in the range -2^-6 to 2^-6 (``h < 18``) is treated as singular. For such a det the engine sets ``m_singular`` and returns 8191 in all eight output words. The threshold is placed where no inverse fits the output range anyway, because ``|det| = s1 s2`` for the singular values of H, and a det below 2^-6 leaves an entry of W near or above 2 in magnitude.

When the det is above the threshold but a post-scaled word saturates, the engine also sets ``m_singular`` and returns the saturated words. The flag therefore means that the result must not be used as a weight, and the caller keeps its previous weights for that bin.

Reciprocal (rk_recip)
---------------------

rk_recip returns ``y`` close to ``2^27 / x`` for a normalized operand ``x`` of 14 bits with bit 13 set, that is ``1/X`` for ``X = x / 2^13`` in the range 1 to 2, with 14 fraction bits. The operand must be normalized by the caller. rk_recip is a data pipeline of 7 cycles without valid or reset. The same module forms the fold-pair weight in rk_upd (``rk_upd_hest_comb``) and the noise estimate of the monitor in rk_ctl (``rk_ctl_mon``).

.. list-table::
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - Seed table
     - ``R = TABLE[x[12:10]]``
     - 14 bits unsigned
   * - Operand modifier
     - ``o = {x[13:10], ~x[9:0]}``
     - 14 bits unsigned
   * - Seed
     - ``y0 = min(floor((R o + 2^12) / 2^13), 16383)``
     - 14 bits unsigned
   * - Residual
     - ``g = sat14(round(2^27 - x y0, 6))``
     - 14 bits signed, 21 fraction bits
   * - Newton-Raphson step
     - ``y = min(max(y0 + round(y0 g, 21), 0), 16383)``
     - 14 bits unsigned

The last two steps are one Newton-Raphson iteration ``y1 = y0 (2 - X y0)``, written as ``y0 + y0 (1 - X y0)`` so that the small residual can be held in 14 bits.

The seed is the table lookup followed by multiplication of "Complex Division Based on Newton Raphson Method", section 4.3. With ``n`` address bits the table holds ``1 / c^2`` for the midpoint ``c`` of each of the ``2^n`` intervals of ``X``, and the product with the modified operand has a relative error of at most ``2^-(2n+2)``. Section 4.1 of the same paper shows that each iteration squares the relative error. The output needs a relative error below 2^-15 (half an LSB of ``y``, which is at least 2^13), which sets the choices below.

.. list-table::
   :header-rows: 1

   * - Address bits
     - Table entries
     - Seed error
     - Iterations to 2^-15
     - Multipliers in series
   * - 1
     - 2
     - 2^-4
     - 2
     - 5
   * - 2
     - 4
     - 2^-6
     - 2
     - 5
   * - 3
     - 8
     - 2^-8
     - 1
     - 3
   * - 7
     - 128
     - 2^-16
     - 0
     - 1

rk_recip uses 3 address bits and one iteration. It is the smallest table that needs only one iteration, which saves two multipliers and four pipeline stages against the 4-entry table. The residual ``g`` stays below 7600 in magnitude, so ``sat14`` never acts on it. The table is generated by ``scripts/gen_recip_seed.py`` into ``rtl/rk_recip_seed.vh`` as ``TABLE[i] = round(2^14 / (1 + (i + 0.5)/8)^2)``:

.. list-table::
   :header-rows: 1

   * - Index
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - Entry
     - 14513
     - 11619
     - 9511
     - 7929
     - 6711
     - 5754
     - 4987
     - 4365

Over all 8192 operands the output is within one LSB of ``2^27 / x`` and the seed error is below 2^-8.1.

Accuracy
--------

For every H whose inverse is not flagged, the product W H differs from the identity by at most 2^-9 in every real and imaginary component of every entry. The test in ``dv/unit/cdiv`` measures this in floating point (NumPy) on the following sets:

.. list-table::
   :header-rows: 1

   * - Set
     - Matrices
   * - Conditioned
     - ``s U diag(1, 1/kappa) V`` with random unitary ``U`` and ``V``, condition number ``kappa`` up to 8, and the scale ``s`` drawn log-uniformly over the whole range in which the components of both H and H^-1 stay within 1.75
   * - Full range
     - Entries drawn uniformly over the full 14-bit range, some divided by 2, 4 or 8, covering a det up to 16 in magnitude
   * - Near-singular
     - det close to the threshold on both sides, and inverses close to the output limit
   * - Singular
     - det exactly zero, rank-one matrices and the zero matrix

An H whose inverse has every component below 1.95 in magnitude is never flagged. The rounding of W alone contributes up to 2^-10 to the error, and the approximation of 1/det contributes at most about 2^-11.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - 1
     - Input registers
   * - 2 to 4
     - Determinant products and two levels of sums
   * - 5 to 7
     - Leading one, shift, prescale rounding
   * - 8 to 10
     - Modulus products, sum and normalization
   * - 11 to 17
     - rk_recip
   * - 18 to 20
     - ``conj(m) y`` products, rounding to ``z``, negation
   * - 21 to 24
     - Adjugate products, sums, post-scale shift and final rounding

The latency is 24 cycles in both builds. ``m_valid`` is asserted in cycle ``t + 24`` for a matrix presented in cycle ``t``.

Delos-MIMO numerics
===================

Every word of the detection datapath is an integer, and every rounding point is stated here.
The Python package ``dlmodel.fixed`` implements exactly these rules and is the reference for
dl_chan, dl_mf, dl_las and dl_soft. Dot products are accumulated exactly, so the RTL may sum in
any order, and a value is rounded only where this document says so.

We detect in a scaled domain. Each layer's channel column is multiplied by its QAM normalization
c, so a layer's real and imaginary parts take odd integer values d in ±(M−1) (M = 2, 4, 8, 16
per real coordinate). The search runs on the real decomposition with 2N coordinates: coordinate
p = l is the real part of layer l and p = N + l its imaginary part, where N is the N_LAYERS
parameter (16 at full size, 4 at reduced size). Layers at or above the job's layer count are
unused. Their rows and columns of every matrix are zero, and their coordinates are never moved.

Number flow
-----------

For every channel block, dl_chan scales H, forms the Gram matrix G exactly, rescales it with a
per-block exponent so that it fills its word, and derives everything the per-RE units need. For
every RE, dl_mf forms the matched filter c = Hs^H y in the same units as G, the MMSE estimate x,
the starting point d0 and z0 = c − G d0. dl_las moves one coordinate per iteration and keeps
z = z0 − G (d − d0) exactly. dl_soft turns either the MMSE estimate or the final search point
into 8-bit LLRs.

Formats
-------

In the tables, Qi.f is a signed fixed-point value with f fraction bits, and UQ is unsigned.

.. list-table:: Per-block values (dl_chan)
   :header-rows: 1

   * - Value
     - Width
     - Format and range
   * - Hs (per layer and stream, I and Q)
     - 16 + 16
     - integer, \|Hs\| <= 2^15 − 1
   * - column shift t_l
     - 6
     - signed, −2 to 16 (−15 for an all-zero column)
   * - block shift s
     - 6
     - signed, −29 to 15
   * - G (real-decomposed, 2N x 2N)
     - ``DL_GZ_W`` = 24
     - integer, \|G_pq\| <= 2^22
   * - G_pp
     - 23
     - unsigned integer, equal for p = l and p = N + l
   * - 1/(2 G_pp)
     - 16 + 6
     - reciprocal mantissa and exponent
   * - Λ_l
     - 38
     - unsigned, G units with 8 fraction bits, saturated at 2^38 − 1
   * - A16 (stored A for dl_mf)
     - 16 + 16 per entry
     - see "MMSE estimate"
   * - x shift v_l
     - 8
     - signed, per layer
   * - c exponent k_m
     - 5
     - per layer, 0 to 27, see "MMSE estimate"
   * - μ_l
     - 24
     - UQ0.24
   * - 1/μ_l, 1/σ²
     - 16 + 6 each
     - reciprocal mantissa and exponent
   * - LLR scale
     - 16 + 7
     - mantissa and signed exponent
   * - SINR record
     - 16 per layer
     - Q7.8 in dB

.. list-table:: Per-RE values
   :header-rows: 1

   * - Value
     - Width
     - Format and range
   * - c (matched filter)
     - 31
     - integer in G units, saturated at ±(2^30 − 1)
   * - c~ (normalized c for the A product)
     - 16
     - Q5.10, saturated
   * - x (MMSE estimate)
     - ``DL_X_W`` = 16
     - Q5.10 in grid units, saturated at ±(2^15 − 1) LSB
   * - d
     - ``DL_D_W`` = 5
     - odd integer in ±(M−1), 0 for unsearched coordinates
   * - z0, z
     - ``DL_Z_W`` = 34
     - integer in G units, never saturates
   * - λ
     - 6
     - even integer in ±30
   * - F
     - ``DL_F_W`` = 41
     - integer in G units
   * - LLR
     - 8
     - Q5.2 in natural-log units, saturated at ±127

Input units
-----------

y and H are signed 16-bit I and Q words. H is in the same units as y, so y = H x + n with
unit-power symbols x. The noise word is E\|n\|² per complex sample and stream, unsigned 32-bit
in units of 2^-4 y-LSB² (UQ28.4). A noise word of 0 is allowed and means zero noise.

Rounding, saturation and the reciprocal
---------------------------------------

Every rounding in the datapath is the same operation. rnd(v, k) rounds v / 2^k to the nearest
integer with ties away from zero, which in hardware is

``rnd(v, k) = (v + 2^(k-1) - (v < 0)) >>> k``     for k >= 1,

and rnd(v, k) for k <= 0 is the exact left shift v << −k. Because this rounding is odd-symmetric,
rounding a Hermitian matrix entry by entry keeps it Hermitian. sat(v, L) clips v to [−L, L].

The reciprocal unit returns a 16-bit mantissa m and an exponent e for a positive integer x of up
to 47 bits:

``e = bitlen(x) + 15,   m = floor((2^e - 1) / x)``

so 2^15 <= m < 2^16 and 1/x is m·2^-e with a relative error below 2^-15. For x <= 0 the unit
returns m = 0 and e = 0, and every product with that reciprocal is then zero. A normalizing
shifter followed by 16 restoring-division stages computes exactly this quotient, so the unit
pipelines one input per cycle. Exponents go up to 62, so they take 6 bits.

Channel block (dl_chan)
-----------------------

**Column scaling.** Each column of H is multiplied by the constant C_l of its layer's QAM order
and then normalized on its own, so that every stored column keeps 15 bits of magnitude whatever
its level and QAM order. With P_l the largest magnitude over the I and Q parts of column l,

``t_l = bitlen(P_l · C_l) - 15,   Hs_l = sat(rnd(H_l · C_l, t_l), 2^15 - 1)``

so the stored column is H_l c_l scaled by 2^(16 − t_l). An all-zero column has t_l = −15 and
Hs_l = 0.

.. list-table::
   :header-rows: 1

   * - qm
     - c_l
     - C_l = round(c_l·2^16)
     - P_l = round(c_l²·2^20)
   * - QPSK
     - 1/√2
     - 46341
     - 524288
   * - 16QAM
     - 1/√10
     - 20724
     - 104858
   * - 64QAM
     - 1/√42
     - 10112
     - 24966
   * - 256QAM
     - 1/√170
     - 5026
     - 6168

We normalize each column rather than the block because a weak 256QAM column next to strong QPSK
columns would otherwise keep only 8 or 9 bits, and its rounding error then leaks the strong layers
into its MMSE estimate.

**Gram and block exponent.** The complex Gram Gc = Hs^H Hs is summed exactly (each entry is
below 2^37 at 32 streams). Entry (l, m) carries the column gains 2^(32 − t_l − t_m), and one block
exponent s takes every entry to common units. s is chosen from the diagonal,

``s = max_l (bitlen(Gc_ll) + 2 t_l - 32) - 22``

over the nonzero columns (s = 0 when all are zero), and entry (l, m), real and imaginary part
separately, becomes

``G_lm = rnd(Gc_lm, 32 - t_l - t_m + s)``

A negative shift is an exact left shift and only occurs at very low input levels. Every stored
diagonal is then at most 2^22, and by Cauchy–Schwarz so is the magnitude of every other entry, so
G fits 24 bits (``DL_GZ_W``). The real decomposition is

``G = [[Re Gc, -Im Gc], [Im Gc, Re Gc]]``

and G_pp = G_ll for both p = l and p = N + l. For dl_mf, layer l's matched-filter shift is
16 − t_l + s, which brings c into the units of G.

**Noise and regularizer.** In G units the noise variance, and the regularizer of layer l with 8
fraction bits, are

``σ² = clip(rnd(noise, 4 + s), 1, 2^47 - 1)``

``Λ_l = min(2^38 - 1, rnd(noise · P_l, 16 + s))``

σ² is clipped at 1 from below, so that zero noise gives large but finite search LLRs. Λ_l is
saturated at 2^30 G units, which is 256 times the largest diagonal of G. A layer with that much
regularization has an MMSE estimate of practically zero either way. Λ_l keeps fraction bits
because a weak 256QAM layer can have a regularizer below one G unit, and its bias μ_l is computed
from it.

**LDL^H.** M = G + diag(rnd(Λ, 8)) over the used layers (complex, N_used x N_used) is factored in
layer order j = 0, 1, ... with the unnormalized columns U (integers in G units) and the unit lower
triangle L (complex Q7.18, saturated at ±(2^25 − 1)). U is saturated at ±(2^32 − 1), which a
positive definite M never reaches, because \|U_ij\|² <= M_ii M_jj < 2^62:

``U_ij = sat(M_ij - rnd(Σ_{k<j} U_ik conj(L_jk), 18), 2^32 - 1)``   for i >= j

``D_j = Re U_jj,   (m_j, e_j) = recip(D_j)``

``L_ij = sat(rnd(U_ij · m_j, e_j - 18), 2^25 - 1)``   for i > j

L needs its 18 fraction bits for a weak layer below strong ones, where L_ij is around 2^-9.

**Singular blocks.** Pivot j is dropped when

``D_j <= M_jj >> 12``

where D_j is the real part of U_jj and M_jj the diagonal of M, both exactly as computed above. The
comparison is signed, so a D_j at or below zero is dropped as well. A dropped pivot means that the
layer has lost 12 bits or more to the layers before it. An exactly dependent layer never reaches
D_j = 0, because the reciprocal's 16-bit mantissa is rounded down, so each L entry is low by up to
2^-15 of itself and the 18 fraction bits of L add their own rounding. A layer that repeats an
earlier column therefore keeps a pivot of up to about 2^-13 of M_jj, and the threshold sits a
factor of two above that. Two equal columns with zero noise, for example, leave a pivot of 35
against M_jj = 1839400, which is below the threshold of 449.

A dropped pivot uses (m_j, e_j) = (0, 0), so its column of L and of W is the unit vector and the
layer adds nothing to A. Its row and column of A are zero, so its MMSE estimate x_l is 0. It gets
ν_l = 2^24 − 1 and μ_l = 1 (see "Bias and SINR"), so its MMSE LLRs are 0 and its SINR record reads
−72.23 dB (−18492 in Q7.8). The search still moves its coordinates with the block's G, and the
other layers are computed as usual.

C0[25] (singular block seen) is set in a job's completion exactly when at least one block of the
job drops the pivot of a used layer (j below the job's layer count). dl_chan reports such a block
to the completion of its job. Blocks of a job that has been killed are not reported, and nothing
else sets the bit. The flag therefore says that some layer got the defined outputs above, and it
is a property of M as the hardware factors it, not of the rank of H.

With noise above zero, D_j is at least about Λ_j, so only a nearly singular channel at very high
SNR, or zero noise, drops a pivot. With zero noise, a layer that is an exact combination of
earlier layers is flagged when it repeats one earlier column (also negated or doubled), and in
most other cases. It is not flagged when the layers it is built from are themselves nearly
dependent. Their L entries are then large, and their rounding to 2^-18 leaves the dependent layer
a pivot of the same order as theirs. The model test of this case (`make test`, model) builds 197
blocks with zero noise whose last layer is an integer combination of 2 to 5 earlier layers, most
of them nearly parallel. 191 are flagged. In each of the other 6, a layer that the last one is
built from keeps only 2^-5.0 to 2^-11.3 of its diagonal, and the last layer keeps 2^-6.5 to
2^-11.4 of its own, so it is kept like the nearly dependent layers before it.

This is acceptable to software for two reasons. A kept pivot in that range cannot be told apart
from the pivot of a layer that is nearly but not exactly dependent, which must be kept, so no
threshold on D_j would separate the two. And the block is still factored with bounded words, so
every output of it follows the rules of this document and only the estimate of the dependent
layer is poor. Software that must detect exact dependence at zero noise has to test H itself.

**Inverse.** The inverse unit triangle W = L^-1 (Q7.18, W_jj = 2^18) is

``W_ij = sat(-rnd(Σ_{k=j}^{i-1} L_ik W_kj, 18), 2^25 - 1)``   for i > j

The pivot reciprocals are applied once per element of W, to the scaled copy V = D^-1 W (complex
integers of 33 bits, real and imaginary part rounded separately):

``V_kj = rnd(W_kj · m_k, 9)``   for j < k,   ``V_kk = m_k · 2^9``

V_kj stays below 2^32 in magnitude, because \|W_kj\| < 2^25 and m_k < 2^16. A dropped pivot has
m_k = 0, so its row of V is zero. A = W^H D^-1 W is then accumulated in units of 2^-f from terms
that are rounded one by one, for l <= m:

``A_lm = sat(Σ_{k >= m, k kept} rnd(conj(W_kl) V_km, 27 + e_k - f), 2^47 - 1)``

``f = 2 + min(max e_k, min e_k + 20)``   over the kept pivots

and the rest of A follows from A_ml = conj(A_lm) and Im A_ll = 0. The largest pivot's own term then
carries 17 or 18 bits unless the pivots span more than 20 bits, in which case the smallest pivot's
term is capped at about 38 bits. The shift of each term is at least 5. The rounding of V moves a
term by at most \|W_kl\| units of its product before the term itself is rounded, and the accuracy
figures below include it. dl_chan forms each entry of the upper triangle once and takes an entry
below the diagonal as the conjugate of its mirror, so A is Hermitian bit for bit. f is 0 when
every pivot is dropped, and A is then zero.

**Bias and SINR.** With ν_l = clip(rnd(Λ_l · A_ll, f + 8 − 24), 1, 2^24 − 1) (UQ0.24, equal to
1 − μ_l), the bias is μ_l = 2^24 − ν_l. A layer with a dropped pivot gets ν_l = 2^24 − 1, so its
MMSE LLRs are close to zero. From these dl_chan stores

* 1/μ_l as recip(μ_l),
* the MMSE LLR scale c_l²·μ_l/ν_l as a 16-bit mantissa and a signed 7-bit exponent (−8 to 47, the top reached by a dropped 256QAM pivot):
  with (m, e) = recip(ν_l) and P = μ_l · m · P_l, the mantissa is rnd(P, bitlen(P) − 16) and the
  exponent is e + 20 − (bitlen(P) − 16). A mantissa that rounds up to 2^16 becomes 2^15 with the
  exponent one lower.
* 1/σ² as recip(σ²),
* 1/(2 G_pp) as recip(2 G_pp) for every coordinate (a zero diagonal gives (0, 0) and that lane
  never moves).

The SINR record is described at the end.

**MMSE estimate.** The A product in dl_mf runs on 16-bit operands, so dl_chan stores A with its
columns scaled to the matched filter's level and each row normalized. The c exponent of layer m
is set by the reach of its matched filter,

``R_m = Σ_q (|Re G_mq| + |Im G_mq|) · (M_q − 1),   k_m = max(0, bitlen(R_m) − 4)``

where q runs over the used layers. Without noise \|c_m\| <= R_m, so c_m / 2^k_m stays below 16
and Q5.10 leaves a factor of two for noise. An exponent taken from G_mm alone saturates for a weak
layer next to strong ones, because most of its c_m is then leakage from the strong layers. With

``B_lm = A_lm << k_m``

``r_l = bitlen(max_m max(|Re B_lm|, |Im B_lm|)) - 15``

``A16_lm = sat(rnd(B_lm, r_l), 2^15 - 1)``   (real and imaginary parts)

``v_l = f - r_l``

dl_mf receives A16 (16 + 16 bits per entry), k_m and the x shift v_l. The 10 fraction bits of c~
and of x cancel in v_l. An all-zero row has r_l = −15 and gives x_l = 0.

.. list-table:: Block coefficients by unit
   :header-rows: 1

   * - Unit
     - Values
   * - dl_mf
     - Hs, 16 − t_l + s, k_m, A16, x shifts, G, QAM orders
   * - dl_las
     - columns of G, G_pp, recip(2 G_pp)
   * - dl_soft
     - G_pp per layer, recip(μ_l), LLR scale, recip(σ²), QAM orders
   * - dl_tile
     - SINR record

G_pp is the same for both coordinates of a layer, so one value per layer is enough outside the
search lanes.

Per RE (dl_mf)
--------------

**Matched filter.** Hs_l^H y is summed exactly (below 2^37) and brought into G units with the
layer's shift, c_l = sat(rnd(Hs_l^H y, 16 − t_l + s), 2^30 − 1) for the real and imaginary parts.
A negative shift is a left shift. c saturates only when y is far above the channel, for example
on a pure-noise input.

**MMSE estimate.** Per layer, c~_m = sat(rnd(c_m << 10, k_m), 2^15 − 1), which is c_m / 2^k_m in
Q5.10, and

``x_l = sat(rnd(Σ_m A16_lm c~_m, v_l), 2^15 - 1)``

with the complex product written out as four real products. x is Q5.10 in grid units for every
used layer, including transform-precoded ones.

**Slice.** A searched coordinate starts at the nearest odd grid point, clamped to the layer's
grid: d0_p = clip(2·(x_p >>> 11) + 1, −(M−1), M−1). A value exactly on an even integer goes up.
Transform-precoded and unused coordinates have d0_p = 0.

**Starting residual.** z0 = c − G d0, exactly. In a las job that has transform-precoded layers,
those layers are cancelled at their unsliced estimate,

``z0 = c - G d0 - rnd(G_T x_T, 10)``

where G_T x_T is the exact sum over the transform-precoded coordinates q of G_pq x_q (Q5.10
products) rounded once per coordinate p. In mode=mmse the G_T x_T term is left out. z0 and d0 are
then not used for detection, but they are defined so that dl_mf's output can be compared.

Search (dl_las)
---------------

Every lane p computes, from z_p, d_p, G_pp and (m_p, e_p) = recip(2 G_pp),

``λ = 2 · rnd(z_p · m_p, e_p)``    (0 when e_p = 0)

and clamps it with the edge rule: if d_p + λ > M − 1 then λ = M − 1 − d_p, and if d_p + λ <
−(M − 1) then λ = −(M − 1) − d_p. Because λ and z_p have the same sign, this is the rule of
equations (8) and (9) of "Hardware implementation of a low-complexity detector for large MIMO".
The lane then computes the exact cost change F = λ² G_pp − 2 λ z_p (equation 4).

A lane reports no move when its coordinate is not searched (a transform-precoded or unused
layer) or when λ = 0. Of the remaining lanes the one with the smallest F wins, the lowest p on
ties. The move is made only when that F is negative: z −= λ_s g_s (column s of G, exact) and
d_s += λ_s. One iteration is one pass of the RE through the lanes, and the final pass that finds
no move counts. An RE with allowance a makes at most a passes. It has converged if some pass
found no move.

The reciprocal's rounding can pick a neighbour of the exact step when z_p / (2 G_pp) is within
2^-11 of a half-integer. F is still exact, so the search stays correct and the cost still falls,
and such a step costs at most G_pp/256 against the best one.

**Range of z.** Every z that the search can reach is c − G d − rnd(G_T x_T, 10) for some d in the
grid, so

``|z_p| <= |c_p| + Σ_q |G_pq| · |v_q| < 2^30 + 2^22 · 32 · 32 < 2^33``

because \|c\| < 2^30, \|G_pq\| <= 2^22, there are at most 32 coordinates and every weight v_q is
either a grid value (at most 15) or a transform-precoded x (below 32). z therefore fits 34 bits
and is never saturated, so the invariant z = z0 − G (d − d0) holds after every move with no
exception. With \|λ\| <= 30 the cost change is below 2^39 + 2^32 in magnitude and fits 41 bits.

Soft bits (dl_soft)
-------------------

LLRs are in Q5.2 natural-log units (one LSB is 0.25), positive for bit 0, and are saturated
symmetrically at ±127, so −128 never occurs. Bits follow the TS 38.211 section 5.1 labels: bits
b0, b2, b4, b6 select the real coordinate and b1, b3, b5, b7 the imaginary one, with b0 and b1
the signs. For example, a 16QAM real coordinate of +3 has b0 = 0 and b2 = 1. Byte k of a layer's
output is bit b_k.

**MMSE LLRs.** The unbiased estimate is u = sat(rnd(x · m, e − 24), 2^15 − 1) in Q5.10 with
(m, e) = 1/μ_l. For every bit, Δ is the smallest (u − s·2^10)² over the grid values s with the bit
equal to 1, minus the smallest over those with the bit equal to 0 (both exact, in units of
2^-20), and

``LLR = sat(rnd(Δ · m_L, e_L + 18), 127)``

with (m_L, e_L) the layer's LLR scale. This is Δ·c_l²·SINR_l scaled to quarter units.

**Search LLRs.** From the final point, for every searched coordinate p and every grid value v of
its layer, F(v) = λ² G_pp − 2 λ z_p with λ = v − d_p (so F(d_p) = 0). For bit i of that
coordinate, F_same is the smallest F over the values whose bit i equals that of d_p, including
d_p itself, and F_flip the smallest over the others. With (m, e) = 1/σ²,

``LLR = sat(rnd(Δ · m, e - 2), 127)``,  Δ = F_flip − F_same if d_p has bit i = 0, else F_same − F_flip.

Transform-precoded layers always get MMSE LLRs, and so does every layer of an RE in a mode=mmse
job and of a degraded RE.

SINR record
-----------

The SINR of layer l is written as a signed Q7.8 value in dB (two's complement, 16 bits), that is
10·log10(μ_l/ν_l). It is computed with a 256-entry table of log2 fractions,

``T[k] = round(4096 · log2(1 + (k + 0.5)/256))``,

``log2q(v) = 4096·(bitlen(v) − 1) + T[((v << 8) >> (bitlen(v) − 1)) & 255]``,

``SINR = rnd((log2q(μ_l) − log2q(ν_l)) · 12330, 16)``

where 12330 is 10·log10(2)·2^12 rounded. Because ν_l >= 1 and μ_l >= 1, the value stays within
±72.3 dB and never saturates. Unused layers read 0. The table and rounding errors together stay
below 0.03 dB.

Width macros
------------

The numerics section of ``rtl/dl_defs.vh`` holds these widths.

.. list-table::
   :header-rows: 1

   * - Macro
     - Value
     - Meaning
   * - ``DL_GZ_W``
     - 24
     - G entries
   * - ``DL_Z_W``
     - 34
     - z0 and z
   * - ``DL_C_W``
     - 31
     - matched filter c
   * - ``DL_D_W``
     - 5
     - d
   * - ``DL_X_W``, ``DL_X_FRAC``
     - 16, 10
     - x and the unbiased estimate
   * - ``DL_HS_W``
     - 16
     - scaled H, one part
   * - ``DL_A_W``
     - 16
     - stored A, one part
   * - ``DL_LAMBDA_STEP_W``
     - 6
     - λ
   * - ``DL_F_W``
     - 41
     - cost change F
   * - ``DL_RCP_W``, ``DL_RCP_E_W``
     - 16, 6
     - reciprocal mantissa and exponent
   * - ``DL_MU_W``
     - 24
     - μ and ν
   * - ``DL_LLR_W``
     - 8
     - LLR
   * - ``DL_SINR_W``
     - 16
     - SINR record entry
   * - ``DL_NOISE_FRAC``
     - 4
     - fraction bits of the noise word

Accuracy
--------

The accuracy target is the requirement's: on i.i.d. Rayleigh channels at 32x16 with 16QAM and
64QAM, the uncoded BER of the bit-exact model must be within 0.25 dB of a double-precision model
of the same algorithm where the BER lies between 10^-2 and 10^-1.5.

``make ber`` measures it. Every channel block holds 48 REs with one i.i.d. Rayleigh H (unit
power per entry), all 16 layers use the same QAM order, the jobs are mode=las with cap 16, and
the budget never runs out. The SNR is 1/σ² per layer and receive stream. Both models see the same
draws. The bit-exact model gets y and H scaled so that I and Q of y have an rms of 4096 (18 dB
below full scale), rounded and clipped to 16 bits, and the noise word computed at the same scale.
The double model gets the unquantized H, y and σ², so input quantization is part of the gap.
Hard decisions are the LLR signs (a zero LLR counts as half an error). The gap is the SNR
difference at equal BER, interpolated linearly in log BER, at 10^-2, 10^-1.75 and 10^-1.5.

.. list-table:: BER gap from ``make ber`` (9216 REs per SNR point)
   :header-rows: 1

   * - QAM
     - BER
     - SNR, double
     - SNR, bit-exact
     - Gap
   * - 16QAM
     - 10^-2
     - 0.35 dB
     - 0.35 dB
     - +0.001 dB
   * - 16QAM
     - 10^-1.75
     - −0.42 dB
     - −0.42 dB
     - +0.001 dB
   * - 16QAM
     - 10^-1.5
     - −1.38 dB
     - −1.38 dB
     - −0.001 dB
   * - 64QAM
     - 10^-2
     - 6.45 dB
     - 6.45 dB
     - −0.002 dB
   * - 64QAM
     - 10^-1.75
     - 5.68 dB
     - 5.68 dB
     - −0.002 dB
   * - 64QAM
     - 10^-1.5
     - 4.67 dB
     - 4.68 dB
     - 0.000 dB

The widths leave a wide margin on this test, which does not exercise mixed QAM orders in one block
or power differences between layers. The model tests run one such case (all four orders, a
20 dB spread of layer powers, 35 dB SNR, quantized inputs for both models). There the bit-exact
MMSE estimate stays within 0.05 grid units rms of the double model, and the final search points
of its four blocks agree with the double model's (the test allows one coordinate in 500). That case set three of the rules above: the per-column normalization of Hs, the reach-based
c exponent and the 18 fraction bits of L.

Model checks
------------

``dv/model/test_numerics.py`` (pytest) checks the model against these rules: the lane step
against a brute-force search of the grid, the z invariant and the cost decrease after every move on
random blocks at both sizes (with and without transform-precoded layers, and on pure-noise and
full-scale inputs), the edge clamp at both edges with QPSK and 256QAM layers in one RE, the tie
rule, the iteration count, singular blocks with zero noise (two equal columns, 200 random
blocks with one copied or negated column, and 197 blocks with one combined layer), a near-singular block that keeps its pivots and slices
to the sent symbols, the reciprocal at zero and negative
inputs, the QAM labels and LLR signs against the TS 38.211 formulas, agreement with the double
model at high SNR and in the mixed-order case above, and the gain of the search over MMSE on the
searched layers when transform-precoded layers are cancelled at their estimate.

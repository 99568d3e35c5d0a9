=====================================
Situla-SD Fixed-Point Study
=====================================

.. sectnum::
   :depth: 2

.. contents::
   :depth: 1
   :local:

Method
======

The study runs the integer detection chain of the interface specification
in NumPy and compares it with floating point on the same quantized inputs.
The chain is the sorted QR decomposition (section Sorted MMSE QR
decomposition), the rotation :math:`\tilde y = Q_1^H y` (section Input,
channel memory and rotation), the prepare arithmetic (section Dispatch) and
the partial Euclidean distance of the tree search (section Tree search). The
fixed-point decision is the exhaustive ML leaf under the fixed-point metric,
with the index tie-break of the search, which is the leaf that the tree
search returns with an unlimited budget. The floating-point decision is the
exhaustive ML decision on the quantized :math:`H` and :math:`y`, with the
metric :math:`|y - Hx|^2`, plus :math:`\sum_j \sigma_j^2 |x_j|^2` when MMSE
is on.

Channels are i.i.d. CN(0,1) Rayleigh, one channel per vector, and symbols
are drawn uniformly from the unit-energy constellation with Gray labels.
The SNR is the received signal power per antenna over the noise power per
antenna, so :math:`\sigma^2 = N_s / 10^{\mathrm{SNR}/10}`. Channel and
received samples are quantized to Q3.12 with rounding and saturation, and
:math:`\sigma^2` to Q4.16.

The quantities reported for every SNR point are listed in the following
table.

==========  ================================================================
Column      Meaning
==========  ================================================================
agree       vectors whose fixed-point decision equals the float decision (%)
ser_fx      symbol error rate of the fixed-point decision
ser_fl      symbol error rate of the float decision
dmet_rms    RMS of the fixed-point metric of the fixed decision minus its
            float metric :math:`|Q_1^H y - R x|^2`, in units of σ²
dmet_max    largest absolute value of that difference, in units of σ²
ctr_sat     vectors with a saturated center (%)
in_sat      saturated input samples (%)
==========  ================================================================

The QR step of the study is checked bit for bit against the executable
model of the QR section (``python3 dv/gen/fixed_point_study.py --check-qrd
500``: 500 matrices, 0 mismatches).

Results
=======

4x4 16-QAM
----------

The results for four streams on four antennas with 16-QAM are listed in the
following table (``python3 dv/gen/fixed_point_study.py --vectors 500 --snr
10 15 20 25 30 35``, 500 vectors per point, seed 2026).

=====  ======  ======  =======  =======  ========  ========  =======  ======
MMSE   SNR     agree   ser_fx   ser_fl   dmet_rms  dmet_max  ctr_sat  in_sat
=====  ======  ======  =======  =======  ========  ========  =======  ======
off    10      100.0   0.4765   0.4765   0.0025    0.0043    0        0
off    15      100.0   0.1700   0.1700   0.0078    0.0129    0        0
off    20      100.0   0.0180   0.0180   0.0240    0.0433    0        0
off    25      100.0   0        0        0.0729    0.1260    0        0
off    30      100.0   0        0        0.2228    0.3754    0        0
off    35      100.0   0        0        0.6399    1.0744    0        0
on     10      99.8    0.5215   0.5225   0.0026    0.0043    0        0
on     15      100.0   0.2095   0.2095   0.0078    0.0142    0        0
on     20      100.0   0.0105   0.0105   0.0243    0.0421    0        0
on     25      100.0   0        0        0.0737    0.1279    0        0
on     30      100.0   0        0        0.2197    0.3507    0        0
on     35      100.0   0        0        0.6342    1.1339    0        0
=====  ======  ======  =======  =======  ========  ========  =======  ======

Larger constellations
---------------------

Exhaustive search limits the larger constellations to fewer streams. The
results with MMSE off are listed in the following table (``python3
dv/gen/fixed_point_study.py --vectors 300 --streams S --antennas S --mod M
--snr ... --mmse 0``, 300 vectors per point, seed 2026).

==========  =====  ======  ======  =======  =======  ========  ========
Modulation  Size   SNR     agree   ser_fx   ser_fl   dmet_rms  dmet_max
==========  =====  ======  ======  =======  =======  ========  ========
64-QAM      2x2    20      100.0   0.3050   0.3050   0.0240    0.0417
64-QAM      2x2    25      99.67   0.0783   0.0783   0.0736    0.1318
64-QAM      2x2    30      100.0   0.0117   0.0117   0.2161    0.3896
64-QAM      2x2    35      100.0   0        0        0.6008    1.2783
256-QAM     2x2    25      97.67   0.3917   0.3917   0.0726    0.1285
256-QAM     2x2    30      98.00   0.1317   0.1350   0.2215    0.4396
256-QAM     2x2    35      99.00   0.0200   0.0233   0.5937    1.2069
256-QAM     2x2    40      100.0   0        0        1.3768    3.5084
1024-QAM    1x1    30      92.33   0.3367   0.3400   0.2104    0.4645
1024-QAM    1x1    35      92.00   0.1667   0.1733   0.5739    1.5151
1024-QAM    1x1    40      93.67   0.0567   0.0433   1.1105    3.1940
1024-QAM    1x1    45      94.00   0.0567   0.0200   2.2255    12.2419
4096-QAM    1x1    35      74.33   0.3833   0.3833   0.5863    1.3376
4096-QAM    1x1    40      73.00   0.2933   0.2133   1.5411    4.0356
4096-QAM    1x1    45      80.67   0.1933   0.0533   3.7130    15.1527
4096-QAM    1x1    50      79.67   0.2033   0.0233   8.5039    29.1879
==========  =====  ======  ======  =======  =======  ========  ========

No center and no input sample saturated in any run. With MMSE on, 2x2
64-QAM gives the same picture (agree 99.67 % to 100 %).

Findings
========

The formats support hard detection up to 256-QAM. For 16-QAM and 64-QAM the
fixed-point decision equals the float decision in at least 99.67 % of the
vectors at every SNR, and the symbol error rates differ by at most 0.002. For 256-QAM the
rare differences are between leaves whose float metrics are within the
metric error, and the error rates stay equal within the statistics.

The PED format is too narrow for 1024-QAM and 4096-QAM. The increment
:math:`\lfloor d^2 / 2^{20} \rfloor` keeps 12 fraction bits of a metric in
which neighbouring points of a unit-energy constellation lie
:math:`4K^2` apart, that is :math:`1.5 \cdot 10^{-3}` for 4096-QAM (6 PED
LSB) and :math:`5.9 \cdot 10^{-3}` for 1024-QAM (24 PED LSB). Leaves near a
decision boundary then get equal or swapped metrics, and equal metrics go to
the lower index. At 50 dB the
4096-QAM symbol error rate is 0.20 against 0.023 in floating point, and at
45 dB the 1024-QAM rate is 0.057 against 0.020. With 20 fraction bits in the
PED, and nothing else changed, 4096-QAM agrees with floating point in 98.3 %
to 100 % of the vectors and the symbol error rates are equal at every point
(``python3 dv/gen/fixed_point_study.py --vectors 300 --streams 1 --antennas
1 --mod 6 --snr 35 40 45 50 --mmse 0 --ped-frac 20``: 0.3833, 0.2133,
0.0533 and 0.0233 for both).

The metric error grows relative to σ² as the SNR rises, because its absolute
size is fixed by the PED LSB and the Q^H and R formats. At 35 dB it reaches
0.6 σ² RMS for 16-QAM and 64-QAM. Hard decisions are not affected, but a
soft output that divides metric differences by σ² will see LLR errors of
that size at high SNR.

Test vectors
============

The generator writes one folder per case (``python3 dv/gen/gen_vectors.py
--out FOLDER --seed N ...``). The files are listed in the following table.
Every line that starts with ``#`` is a comment, and the first line names the
command that wrote the file.

============  ================================================================
File          Contents
============  ================================================================
beats.hex     one input beat per line in transfer order, ``TTTT DDDD...``,
              TUSER in 4 hex digits and TDATA in 64 hex digits, most
              significant first
program.txt   APB writes that program and commit the descriptor, one per
              line, ``W ADDR DATA`` in hex, the commit last
desc.txt      the descriptor, one ``field value`` pair per line, with the
              field names of ``sit_desc_t``
expected.txt  one line per data vector, ``sym vec | idx ... | llr ...``:
              the I and Q point indices of every input stream of the float
              exhaustive ML decision, then the 12 float max-log LLRs of
              every stream, :math:`(d_1 - d_0)/\sigma^2`
channel.txt   float sorted QR per subcarrier (permutation and
              :math:`|r_{kk}|`), for reference
meta.txt      seed, SNR, σ², channel scale and saturated sample count
============  ================================================================

Channels are uploaded as one matrix per subcarrier, columns 0 to 3, with the
first and last markers on the first and last matrix, and every symbol sends
vectors 0 to N−1 with sos on vector 0. The channel scale (default 1.0)
multiplies H and y before quantization and σ² by its square, which leaves an
entry of H 11 standard deviations and a received sample of four streams 5.6
standard deviations inside the ±8 input range.

Reference model checks
======================

The reference model (``dv/model``) is checked by the commands in the
following table.

=============================================  ================================
Command                                        Result
=============================================  ================================
``make -C dv/model check``                     self-test, 39 checks passed:
                                               the unlimited search equals
                                               exhaustive ML on 19,051 random
                                               problems (BPSK to 64-QAM, one
                                               to four streams, MMSE on and
                                               off, no saturated center), and
                                               five end-to-end scenarios; then
                                               the model QRD against the QR
                                               section's model, 5,400
                                               matrices of every kind, 0
                                               differ
``build/model/sit_model_selftest --replay D``  hard LLR signs of the model
                                               against the float max-log
                                               LLRs of a generated folder D
=============================================  ================================

For a 4x4 16-QAM folder at 30 dB without MMSE (``--seed 2``) and one at
14 dB with MMSE (``--seed 3 --mmse 1``), both written with ``gen_vectors.py
--streams 4 --antennas 4 --mod 2 --subcarriers 32 --symbols 2``, all 1,024
compared bits of each folder agree.

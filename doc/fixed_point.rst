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
500``, 500 matrices, 0 mismatches on release 2.0). The study's step covers
four columns, so the check compares the first four rows, diagonals and
permutation entries and the first six off-diagonal pairs of the
eight-column record.

Results
=======

Every run below uses the specified 40-bit PED with 20 fraction bits, which
is the default of the study (``--ped-frac 20``). The runs were made on the
release-1.0 tree, and neither the study nor the formats it models have
changed since.

4x4 16-QAM
----------

The results for four streams on four antennas with 16-QAM are listed in the
following table (``python3 dv/gen/fixed_point_study.py --vectors 500 --snr
10 15 20 25 30 35``, 500 vectors per point, seed 2026).

=====  ======  ======  =======  =======  ========  ========  =======  ======
MMSE   SNR     agree   ser_fx   ser_fl   dmet_rms  dmet_max  ctr_sat  in_sat
=====  ======  ======  =======  =======  ========  ========  =======  ======
off    10      100.0   0.4765   0.4765   0.0005    0.0029    0        0
off    15      100.0   0.1700   0.1700   0.0009    0.0044    0        0
off    20      100.0   0.0180   0.0180   0.0017    0.0068    0        0
off    25      100.0   0        0        0.0033    0.0179    0        0
off    30      100.0   0        0        0.0059    0.0219    0        0
off    35      100.0   0        0        0.0092    0.0364    0        0
on     10      100.0   0.5225   0.5225   0.0004    0.0015    0        0
on     15      100.0   0.2095   0.2095   0.0010    0.0042    0        0
on     20      100.0   0.0105   0.0105   0.0018    0.0080    0        0
on     25      100.0   0        0        0.0033    0.0144    0        0
on     30      100.0   0        0        0.0058    0.0329    0        0
on     35      100.0   0        0        0.0109    0.0404    0        0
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
64-QAM      2x2    20      100.0   0.3050   0.3050   0.0011    0.0046
64-QAM      2x2    25      100.0   0.0783   0.0783   0.0021    0.0123
64-QAM      2x2    30      100.0   0.0117   0.0117   0.0049    0.0326
64-QAM      2x2    35      100.0   0        0        0.0078    0.0306
256-QAM     2x2    25      99.67   0.3900   0.3917   0.0024    0.0102
256-QAM     2x2    30      100.0   0.1350   0.1350   0.0064    0.0316
256-QAM     2x2    35      100.0   0.0233   0.0233   0.0126    0.0511
256-QAM     2x2    40      100.0   0        0        0.0219    0.0885
1024-QAM    1x1    30      100.0   0.3400   0.3400   0.0078    0.0329
1024-QAM    1x1    35      99.67   0.1700   0.1733   0.0173    0.0892
1024-QAM    1x1    40      100.0   0.0433   0.0433   0.0309    0.1464
1024-QAM    1x1    45      100.0   0.0200   0.0200   0.0775    0.4658
4096-QAM    1x1    35      98.33   0.3833   0.3833   0.0193    0.1003
4096-QAM    1x1    40      99.33   0.2133   0.2133   0.0373    0.2132
4096-QAM    1x1    45      100.0   0.0533   0.0533   0.0884    0.3764
4096-QAM    1x1    50      99.67   0.0233   0.0233   0.1092    0.8065
==========  =====  ======  ======  =======  =======  ========  ========

No center and no input sample saturated in any run. With MMSE on, 2x2
64-QAM agrees with floating point in every vector at 20, 25, 30 and 35 dB
(``--streams 2 --antennas 2 --mod 3 --snr 20 25 30 35 --mmse 1``).

Findings
========

The formats support hard detection up to 4096-QAM. For 16-QAM, 64-QAM and
MMSE on or off, the fixed-point decision equals the float decision in every
vector at every SNR. For 256-QAM to 4096-QAM the rare differences are
between leaves whose float metrics lie within the metric error, and the
symbol error rates are equal within 0.004 at every point.

The study covers one to four streams and was not run with five to eight.
Release 2.0 keeps every format of the number format table for all stream
counts. At eight streams the float accuracy of the QR unit is checked by
the mixed float accuracy check of its testbench (Interface Specification,
section Sorted MMSE QR decomposition), and ``eight_qpsk_accuracy`` compares
the hard decisions and LLRs of 8x8 QPSK with float exhaustive ML and
max-log (``make test``).

The earlier 32-bit PED with 12 fraction bits kept too little of a metric in
which neighbouring points of 4096-QAM lie :math:`4K^2 = 1.5 \cdot 10^{-3}`
apart. With it, 4096-QAM 1x1 at 50 dB has a symbol error rate of 0.203
against 0.023 in floating point, and agrees with floating point in 79.67 %
of the vectors (the 4096-QAM command above with ``--ped-frac 12``). The 20
fraction bits remove that loss.

The metric error still grows relative to σ² as the SNR rises, because its
absolute size is fixed by the Q^H and R formats. For 16-QAM it is 0.009 σ²
RMS at 35 dB, against 0.64 σ² with 12 fraction bits, so an LLR formed from
a metric difference divided by σ² carries an error of about 0.01 LLR per
unit of LLR scale.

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
              TUSER in 4 hex digits (5 where bit 16 is set) and TDATA
              in 64 hex digits, most significant first
program.txt   APB writes that program and commit the descriptor, one per
              line, ``W ADDR DATA`` in hex, the commit last
desc.txt      the descriptor, one ``field value`` pair per line, with the
              field names of ``sit_desc_t`` (four modulation and σ² values
              up to four streams, eight beyond)
expected.txt  one line per data vector, ``sym vec | idx ... | llr ...``:
              the I and Q point indices of every input stream of the float
              exhaustive ML decision, then the W float max-log LLRs of
              every stream (W = 12 up to four streams, 6 beyond),
              :math:`(d_1 - d_0)/\sigma^2`
llr.txt       one line per data vector, ``sym vec | clip | L ...``: the
              LLR clip of the descriptor, then the float max-log LLR of
              every bit of every stream in LLR units,
              :math:`s\,(d_1 - d_0)/\sigma^2_k` with s = ``llr_scale`` /
              256, the programmed σ² and the quantized samples, unclipped
tx.txt        one line per data vector, ``sym vec | idx ...``: the I and Q
              point indices of the transmitted point of every input stream,
              in the order of expected.txt
channel.txt   float sorted QR per subcarrier (permutation and
              :math:`|r_{kk}|`), for reference
meta.txt      seed, SNR, σ², channel scale and saturated sample count
============  ================================================================

Channels are uploaded as one matrix per subcarrier, columns 0 to 3 up to
four streams and 0 to 7 beyond, with the first and last markers on the
first and last matrix, and every symbol sends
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
``make -C dv/model check``                     self-test, 142 checks passed.
                                               The unlimited search equals
                                               exhaustive ML on 17,965
                                               problems through the QR chain
                                               (one to four streams, BPSK to
                                               64-QAM, MMSE on and off), 400
                                               of five to eight streams (BPSK
                                               and QPSK) and 13,009 random
                                               engine loads, and 13
                                               end-to-end scenarios pass,
                                               three of them with six or
                                               eight streams. The model QRD
                                               then equals the QR section's
                                               model on 10,860 matrices, 5,430
                                               of them of eight columns.
``build/model/sit_model_selftest --replay D``  hard LLR signs of the model
                                               against the float max-log
                                               LLRs of a generated folder D
=============================================  ================================

The replays of the following table were run on folders written with
``gen_vectors.py --subcarriers 32 --symbols 2`` and the streams, antennas,
modulation code, seed, MMSE flag and SNR given, so each compares 1,024 bits.
D and C are the generator's defaults (400 and 8) unless given.

=====  ==========  ====  ====  =====  ========  ======  ===  ===========
Size   Modulation  Code  Seed  MMSE   SNR (dB)  D       C    Bits differ
=====  ==========  ====  ====  =====  ========  ======  ===  ===========
4x4    16-QAM      2     2     off    30        400     8    0
4x4    16-QAM      2     3     on     14        400     8    0
8x8    QPSK        1     3     on     14        400     8    0
8x8    QPSK        1     2     off    30        400     8    11
8x8    QPSK        1     2     off    30        20,000  255  0
=====  ==========  ====  ====  =====  ========  ======  ===  ===========

The 11 differing bits of the 8x8 folder at D = 400 all lie in its two
beats with the early-stop flag (vector 3 of each symbol), whose searches
were stopped before they reached the ML leaf. With D = 20,000
and C = 255 the same draw has no early stop and agrees in every bit. The
early-stop count was taken with a copy of the replay that prints the flags
of every beat.

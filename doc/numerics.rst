Numerics
========

The RTL and the bit-true model in ``dv/model`` compute every value of the
decoder by the rules below, bit for bit, and a vector passes only when hard
bits, iteration counts, CRC flags, report words and completion fields agree. Terms and equations of 3GPP TS 38.212 are used
without restating them where the block follows the standard unchanged.

Formats
-------

Every adder saturates to the symmetric range of its output, so the most
negative two's complement code never appears and negation is exact.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bits
     - Format
     - Range (LSBs)
   * - Demapper LLR (input)
     - 8
     - signed integer
     - -127 to 127 (-128 is read as -127)
   * - CSI magnitude
     - 8
     - unsigned, 2 integer and 6 fraction bits
     - 0 to 255
   * - Scale
     - 12
     - unsigned, 4 integer and 8 fraction bits
     - 0 to 4095
   * - Channel LLR
     - 6
     - signed, 1 sign, 2 integer and 3 fraction bits
     - -31 to 31
   * - Combined soft value (channel bank, HARQ buffer in format 0)
     - 8
     - signed, LSB of the channel LLR
     - -127 to 127
   * - Companded soft code (HARQ buffer in format 1 or 2)
     - 6 or 4
     - signed code of a companded value (see Soft-buffer companding)
     - -31 to 31 or -7 to 7
   * - APP
     - 9
     - signed, same LSB
     - -255 to 255
   * - Variable-to-check message Q
     - 9
     - signed, same LSB
     - -255 to 255
   * - Check message R
     - 6
     - sign and 5-bit magnitude
     - -31 to 31
   * - Offset
     - 5
     - unsigned, check-message LSBs
     - 0 to 31

An LLR above zero favours bit 0. A value of exactly zero decides bit 0.

In the formulas below ``sat(x, m)`` is ``min(max(x, -m), m)``.

Segmentation and rate-matching parameters
-----------------------------------------

The base graph is taken from the descriptor. With A payload bits, the TB CRC
is CRC24A when A is above 3,824 and CRC16 otherwise, and B = A + L. C, K',
Zc, the set index, K and F follow TS 38.212 clause 5.2.2 with Kcb = 8,448
for BG1 and 3,840 for BG2 and the BG2 choice of Kb by B. When B' is not a
multiple of C, K' is B'/C rounded up and the payload of the last block is
padded with zeros before its CRC, as the py3gpp segmentation does (the TBS
sizes of TS 38.214 never need this). K' includes the block CRC, so a block
holds K' - 24 payload bits when C is above 1 and A + L bits when C is 1. The
filler bits are codeword positions K' to K - 1. N is 66 Zc for BG1 and 50 Zc
for BG2.

Ncb is N unless the descriptor enables limited-buffer rate matching. Then
Ncb = min(N, floor(3 TBS_LBRM / (2 C))), which is the clause 5.4.2.1 value
with R_LBRM = 2/3 and the reference size TBS_LBRM given in the descriptor.

With Nl layers and modulation order Qm, block r of C receives
E_r = Nl Qm floor(G / (Nl Qm C)) when r <= C - mod(G / (Nl Qm), C) - 1
and E_r = Nl Qm ceil(G / (Nl Qm C)) otherwise. The starting position k0
follows Table 5.4.2.1-2 for the descriptor's redundancy version, with the
floor taken over the product with Ncb before multiplying by Zc.

The code table stores the raw shift coefficient V of each circulant for all
eight lifting-size sets. The shift used for lifting size Zc is V mod Zc.

Example: BG2 with A = 104 gives L = 16, B = 120, C = 1 and K' = 120. B is
at most 192, so Kb = 6, Zc = 20 (set index 2), K = 200, F = 80 and
N = 1,000. Codeword columns 6 to 9 hold only filler bits.

Example: BG1 with A = 600 gives K' = 616, Zc = 28 (set index 3), F = 0 and
N = 1,848. With limited-buffer rate matching and TBS_LBRM = 1,200,
Ncb = min(1,848, 1,800) = 1,800, and RV 3 starts at
k0 = floor(56 * 1,800 / (66 * 28)) * 28 = 54 * 28 = 1,512.

LLR front end
-------------

Each input byte x becomes a channel LLR

``c = sign(v) * min((|v| + 2^13) >> 14, 31)`` with ``v = x * s * g``,

where s is the descriptor's 12-bit scale and g is a 2.6 fixed-point gain.
Without CSI, g = 64 (one). In CSI mode g = max(csi, 64), so the symbol's
CSI magnitude applies only when it is above 1.0, and a CSI of exactly 1.0
or below leaves the LLR as it is. The rounding is half away from zero.

Example: x = -37, s = 0x0A0 (0.625), no CSI. v = -37 * 160 * 64 = -378,880,
and ``|v| + 8,192`` = 387,072 shifted right by 14 gives 23, so c = -23.

In CSI mode the CSI buffer holds one byte per modulation symbol. LLR t of
the job's LLR stream (blocks concatenated, t counted from 0) belongs to
symbol floor(t / Qm), and that symbol's CSI byte is byte floor(t / Qm) of the
CSI buffer. E_r is a multiple of Qm, so no symbol spans two blocks.

De-interleaving and de-selection
--------------------------------

Block r owns E_r consecutive LLRs of the stream, starting at the sum of the
earlier blocks' E. Within the block, LLR k Qm + j (symbol k, stream j) is
e-sequence entry j E_r / Qm + k, which inverts the bit interleaver of
clause 5.4.2.2. Entry i of the e-sequence maps to the circular-buffer
position reached by advancing i non-filler positions from k0, wrapping at
Ncb, as in clause 5.4.2.1. Entry 0 is the first non-filler position at or
after k0. It differs from k0 when k0 falls inside the filler range, which
happens with a limited buffer and also with the full buffer for small BG1
blocks at RV 1 (BG1, A = 32, Zc 3: k0 = 51, filler at positions 42 to 59
of the circular buffer). Circular-buffer position p is codeword position
p + 2 Zc, and codeword position b lies in column floor(b / Zc), lane
b mod Zc.

Repetition and accumulation order
---------------------------------

When E_r exceeds the number of non-filler positions, positions receive more
than one LLR. The combined soft value of a position is formed by a fold that
starts at 0 and adds each of its LLRs in turn with ``sat(acc + c, 127)``.
The order of the adds is part of this definition:

1. Symbols are grouped in windows of 64, counted from the block's first
   symbol, whatever the alignment of the buffer. Window w holds symbols
   64 w to 64 w + 63 (fewer in the last window).
2. Windows are taken in ascending order.
3. Within a window the streams are taken in ascending order, stream j
   contributing its LLRs of that window in symbol order.

Example: BG2, A = 24, Zc = 7, QPSK, E = 3,200. Every non-filler position
receives 10 LLRs. With +31 on stream 0 and -31 on stream 1 the fold
alternates between runs of +31 and -31 per window, and the saturation after
each add is what makes the order matter.

Here the 320 non-filler positions divide E / Qm = 1,600 exactly, so entry k
of stream 0 and entry k of stream 1 land on the same position. In window
order every position receives +31 and then -31 within each window and ends
at 0. Adding all of stream 0 before stream 1 would give 127 and then -28.

Channel bank contents
---------------------

The value the decoder reads for codeword position b of the block is:

* +127 when b is a filler position (K' <= b < K);
* 0 when b is in the punctured columns 0 and 1 or at or beyond
  circular-buffer position Ncb;
* without HARQ, the combined soft value when b was received and 0 otherwise;
* with HARQ, the value after HARQ combining (below), also when b was not
  received in this transmission.

Filler positions are forced at every read, so a column that holds only
filler bits reads correctly without being written.

HARQ combining
--------------

With HARQ in use, each position of the block's circular buffer, 0 to Ncb - 1,
holds ``sat(h + x, 127)``, where h is the stored soft value and x the
combined value of this transmission (0 where nothing was received). A first
transmission takes h = 0 and does not read the buffer. The result is written
back to the soft buffer.

In the companded formats 1 and 2 (Soft-buffer companding below) the stored
code of each position is first expanded to its 8-bit value h. The 8-bit sum goes into the channel bank, so the
decoder works on the uncompressed combined value of this transmission. The
same sum is then compressed to a code and packed into the soft buffer in the
layout of the interface chapter. Compression error therefore reaches only
later transmissions. Filler positions are stored as the top positive value
of the format (+127 in format 0, code +31 or +7 in formats 1 and 2) and are
still forced to +127 on every bank read.

Example in format 1: a stored code of +27 (value 56) and x = +31 give 87 in
the bank, and code +29 (value 80) is stored.

Soft-buffer companding
----------------------

HARQ_FORMAT selects how the soft buffer stores a combined value. Format 0
stores the 8-bit value itself, and compression and expansion are the
identity. A stored byte of -128 in format 0 enters the saturating add as
-128, as in release 1.0. Formats 1 and 2 store a W-bit two's complement code
c (W = 6 or 4) whose magnitude is at most T = 2^(W-1) - 1 (31 or 7).

Expansion. A code c maps to ``sign(c) * V(|c|)``, where V is piecewise
linear in four segments. In segment i, whose first code is b and first
value a, ``V(m) = a + (m - b) * step``. The pattern -2^(W-1) (binary 100000
or 1000) is never written and expands to -V(T), which is -112 or -28.

Compression. For an 8-bit value x, let ``m = min(|x|, 127)``, so -128
compresses as -127. Take the highest segment whose first value a is at most
m, and form ``q = b + ((m - a + step / 2) >> log2(step))``, with step / 2
taken as 0 for a step of 1. This rounds the magnitude to the nearest value,
and a tie goes away from zero. A q above T is set to T, and the code is
``sign(x) * q``. Rounding at the top of a segment can carry q into the next
segment, because each segment starts one step of the segment below above
that segment's last value. The input magnitudes of a segment in the tables
below are those that compress to its codes under this rule.

.. list-table:: Format 1, 6-bit codes
   :header-rows: 1

   * - Segment
     - Input magnitude m
     - Step
     - Codes
     - Values
   * - 0
     - 0 to 15
     - 1
     - 0 to 15
     - 0 to 15
   * - 1
     - 16 to 30
     - 2
     - 16 to 23
     - 16, 18, ..., 30
   * - 2
     - 31 to 59
     - 8
     - 24 to 27
     - 32, 40, 48, 56
   * - 3
     - 60 to 127
     - 16
     - 28 to 31
     - 64, 80, 96, 112

.. list-table:: Format 2, 4-bit codes
   :header-rows: 1

   * - Segment
     - Input magnitude m
     - Step
     - Codes
     - Values
   * - 0
     - 0 to 1
     - 1
     - 0 to 1
     - 0, 1
   * - 1
     - 2
     - 2
     - 2
     - 2
   * - 2
     - 3 to 9
     - 4
     - 3 to 4
     - 4, 8
   * - 3
     - 10 to 127
     - 8
     - 5 to 7
     - 12, 20, 28

Examples in format 1: x = 17 lies halfway between 16 and 18 and gives code
17 (value 18), x = 31 gives code 24 (value 32) in the next segment, x = -45
gives code -26 (value -48), and x = -128 gives code -31 (value -112). In
format 2, x = 10 gives code 5 (value 12).

Two properties follow, and both are checked over every code and every 8-bit
value:

* compress(expand(c)) = c for every code other than the unused pattern, so
  a position that a transmission does not change keeps its code when the
  pass writes it back.
* For every x with ``|x| <= V(T)``, expand(compress(x)) differs from x by at
  most half the step of the segment that the compression rule takes for x,
  and every larger ``|x|`` gives the top code. Zero is exact.

Active layers
-------------

Let T be the highest codeword column that holds channel information, which
is the highest column written by this transmission or, with HARQ, holding a
nonzero stored value h before combining. Layers 0 to 3 are always
processed. An extension layer l (l >= 4) is processed when its degree-one
parity column, column 22 + l for BG1 and 10 + l for BG2, is at or below T.
The active layers are therefore layers 0 to max(3, T - 22) for BG1 and 0 to
max(3, T - 10) for BG2, and M_a is their number. An inactive layer would
carry zero messages, so leaving it out does not change the result of the
active ones.

Layered offset min-sum
----------------------

The active layers are processed in the layer order of the generated code
table (file ``rtl/core/uln_code_schedule.txt``), skipping the inactive ones.
The table lists, for each base graph, the layer order and, per layer, the
column read and write orders. Only the layer order affects values.

Before the first layer, APP(b) is the channel bank value of position b,
sign-extended to 9 bits. Check messages are zero in the first sweep of each
attempt. For layer l with shift P(l, c) on column c, lane z of the layer
works on codeword position c Zc + ((z + P) mod Zc) of each of its columns:

1. For every edge, ``Q = sat(APP - R_old, 255)``.
2. ``m = min(|Q|, 31)``. Over the layer's edges, min1 is the smallest m,
   idx the first edge (in ascending column order) that holds it, and min2
   the smallest m of the other edges.
3. The offset o is applied inside the search: ``min1' = max(min1 - o, 0)``
   and ``min2' = max(min2 - o, 0)``. These, idx and the signs are stored.
4. The sign of an edge is 1 when Q < 0. S is the XOR of all signs in the
   layer.
5. The new message of an edge has magnitude min2' on edge idx and min1'
   elsewhere, and sign S XOR the edge's own sign.
6. ``APP = sat(Q + R_new, 255)``.

The offset is the descriptor's when it overrides, otherwise the register
default for the block's base graph. Because max(x - o, 0) is monotone, taking
the offset before or after the minimum search gives the same min1' and min2'.

Example: an edge set with Q = (+40, -3, +5) and o = 2 gives m = (31, 3, 5),
min1 = 3, idx = 1, min2 = 5, min1' = 1, min2' = 3, S = 1. The new messages
are (-1, +3, -1) and the new APP values (+39, 0, +4).

Hard decision and early termination
-----------------------------------

The hard decision of a value is 1 when it is below zero. For each processed
layer the termination unit forms, per lane, the XOR of the new hard
decisions of the layer's columns, and notes whether any new hard decision
differs from the hard decision of the APP value read for that edge in the
same layer. A counter of consecutive good layers is kept per attempt:

* when some lane's parity is 1 the counter is cleared to 0;
* otherwise, when a hard decision changed, the counter is set to 1;
* otherwise the counter is incremented.

When the counter reaches M_a after a layer, the current hard decisions
satisfy every active check. With early termination enabled the core stops
after that layer, and no later layer changes any value. The counter starts
at 0 at each attempt, so the earliest stop is after the last layer of the
first sweep. A block whose hard decisions satisfy every active check when
loaded stops after the first sweep, with one iteration used.

A position read as zero (punctured, not received, or in a partly received
column) has the hard decision 0. If its bit is 1, the first layer that
moves it across zero changes a hard decision and sets the counter to 1. A
noiseless block therefore stops after the first sweep only when every
position read as zero carries bit 0, and otherwise in a later sweep,
usually the second.

Iterations used is the number of sweeps begun, so a stop inside sweep i
reports i. Without a stop, decoding ends after the descriptor's iteration
cap of sweeps (1 to 63). The syndrome flag of the report is set when the
counter is at least M_a when decoding ends.

Note that a check message is at most 31 - o in magnitude. A position in a
degree-one parity column whose channel bank value has the wrong sign and a
magnitude above 31 - o is therefore never corrected. This can happen to a
single channel LLR of -31 when o is 1 or more, and is common after heavy
repetition or HARQ combining. Such a block runs to the cap and ends with a
passing CRC and a clear syndrome flag. It is not retried, because only a
failing CRC starts a retry.

CRC check
---------

After decoding, the hard decisions of codeword positions 0 to K' - 1 (the
punctured columns included, which carry payload) are checked against the
block CRC: CRC24B when C is above 1, otherwise the TB CRC. A CRC passes when
the register after the last bit is zero. Generator polynomials are those of
clause 5.1. Registers start at zero, and bits enter most significant first,
in codeword order. A block whose LLRs are all zero therefore decodes to an
all-zero payload that passes its CRC, so the status cannot tell an erased
transmission from a good one of zeros.

Retry
-----

When retry is built and enabled in the descriptor, a block whose CRC check
fails is decoded once more from the unchanged channel bank, with the retry
offset and the same iteration cap and early-termination setting. The
syndrome flag alone does not cause a retry, because a block that converges
in its last sweep passes its CRC with the flag clear, and a second attempt
would only put it at risk. The retry offset is the descriptor's when it
overrides, otherwise the register default for the base graph. The second
attempt's hard decisions, iterations, syndrome flag and CRC flag are
reported, with the retried flag set.

Output
------

For C above 1 the payload bits of block r are its first K' - 24 hard
decisions, and the transport block is the first A + L bits of the
concatenation over r of these, so the padding of the last block is left
out. For C equal to 1 it is the block's first A + L hard decisions. The
first A bits are the payload, and the TB CRC is checked over all A + L.
Payload bit i is written to byte floor(i / 8), bit 7 - (i mod 8), of the
output buffer.

Report word r carries block r's iterations used, syndrome flag, CRC flag and
retried flag. The completion record carries the TB CRC flag, the number of
blocks whose CRC check failed, the largest and the sum of the reported
iteration counts, and whether any block was retried. The status is OK when
the TB CRC passes and TB CRC failure otherwise. The payload and reports are
written in both cases.

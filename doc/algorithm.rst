Algorithm specification
=======================

This chapter defines every computation whose result is visible in the coded
stream or in LPDDR. The reference model and the RTL are both written from it,
and where they disagree this text decides. The coding algorithm follows
Section III of "Hyperspectral Image Compression Using Three-Dimensional
Wavelet Coding" (Tang, Pearlman and Modestino) within each cube. The choices
that the reference document leaves open are settled here.

Geometry
--------

A line is B band-lines of 512 samples, received band by band. B is a multiple
of 16 from 16 to 256 and is fixed for a job. A stripe is 32 consecutive lines
counted from the first line of the job, and a segment is 16 consecutive bands
starting at a multiple of 16. Samples are 14-bit unsigned. Ingest subtracts
8192, so the transform input is signed.

The transform has three dyadic levels. At level l (1 to 3) a segment has
n = 16 >> (l-1) bands, a band-line has W = 512 >> (l-1) pixels and a stripe
has Y = 32 >> (l-1) lines. Level 1 takes the whole stripe. Level l+1 takes
the LLL part of level l.

Lifting
-------

The 5/3 filter is the reversible integer lifting with floor rounding. For a
sequence x[0..N-1] with N even::

    H[i] = x[2i+1] - floor((x[2i] + x[2i+2]) / 2)      i = 0 .. N/2-1
    L[i] = x[2i]   + floor((H[i-1] + H[i] + 2) / 4)    i = 0 .. N/2-1

with whole-sample symmetric extension at both ends, so x[N] = x[N-2] and
H[-1] = H[0]. The outputs are placed in Mallat order, L[i] at index i and
H[i] at index N/2 + i.

At each level the filter is applied first across the n bands of every
segment (separately for each pixel of each line), then across the W pixels of
every band-line, then across the Y lines of the stripe (separately for each
band and pixel). No step crosses a segment, strip or stripe edge, so no state
carries from one stripe to the next. Intermediate values fit in 24 bits. The
largest 5/3 output magnitude is 170,368 (level-3 HHH).

After level l, a coefficient at Mallat position (band s within its segment,
pixel x, line y) belongs to the spectral-high half when s >= n/2, the
cross-track-high half when x >= W/2 and the along-track-high half when
y >= Y/2. The subband type is tau = 4*sigma + 2*alpha + chi, with sigma,
alpha and chi the three half flags (spectral, along-track, cross-track). Type
0 (LLL) of levels 1 and 2 is the next level's input, with pixel x and line
y unchanged and the band renumbered to k*(n/2) + s for index s of segment
k, since a segment of the next level has half as many bands.

The 9/7 filter is the CDF 9/7 lifting in fixed point, with every lifting
step rounded to an integer, so every value between steps and every output is
an integer. The constants are integers in units of 2^-14:

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Real constant
   * - CA
     - -25987
     - alpha = -1.586134342
   * - CB
     - -868
     - beta = -0.052980119
   * - CG
     - 14466
     - gamma = 0.882911076
   * - CD
     - 7266
     - delta = 0.443506852
   * - CL
     - 13318
     - 1/K = 0.812893066
   * - CH
     - 20155
     - K = 1.230174105

With r(v) = floor((v + 8192) / 16384), an arithmetic shift right by 14 after
adding 8192, the steps for a sequence x[0..N-1] with N even are::

    D1[i] = x[2i+1] + r(CA * (x[2i] + x[2i+2]))
    S1[i] = x[2i]   + r(CB * (D1[i-1] + D1[i]))
    D2[i] = D1[i]   + r(CG * (S1[i] + S1[i+1]))
    S2[i] = S1[i]   + r(CD * (D2[i-1] + D2[i]))
    L[i]  = r(CL * S2[i])
    H[i]  = r(CH * D2[i])

for i = 0 .. N/2-1. The extension is the same whole-sample symmetric
extension as for 5/3, written per step: x[N] = x[N-2], D1[-1] = D1[0],
S1[N/2] = S1[N/2-1] and D2[-1] = D2[0]. With these scale factors the low
band has a DC gain of 1 and the high band a Nyquist gain of 2, as for 5/3.
The steps, the axes, their order and the Mallat placement are those of the
5/3 filter above.

At level 1 every sample of a 9/7 stripe is multiplied by 3 before the
spectral lifting, so every 9/7 coefficient is three times that of the
unscaled transform. A decoder divides the samples by 3 after the inverse
transform. The gain makes the rounding of the lifting steps small against
the signal, which keeps the fixed-point transform within 0.1 dB PSNR of the
same transform (gain included) in double precision (``make test-psnr``). The
5/3 transform has no gain.

The 9/7 filter serves fixed-rate and fixed-quality jobs. A lossless job with
the 9/7 filter is refused at START, with its own error-log reason.

The 9/7 range follows from the L1 norms of the equivalent filters with
interior extension, for samples from -8192 to 8191 and the gain of 3. The
largest magnitudes of each pass are:

.. list-table::
   :header-rows: 1

   * - Level
     - Axis
     - Pass input
     - Inside the pass (D1)
     - Pass output
   * - 1
     - spectral
     - 24,576
     - 102,538
     - 63,781
   * - 1
     - cross-track
     - 63,781
     - 266,112
     - 165,529
   * - 1
     - along-track
     - 165,529
     - 690,630
     - 429,590
   * - 2
     - spectral
     - 64,637
     - 226,911
     - 122,931
   * - 2
     - cross-track
     - 122,931
     - 431,557
     - 233,799
   * - 2
     - along-track
     - 233,799
     - 820,767
     - 444,657
   * - 3
     - spectral
     - 58,183
     - 200,371
     - 111,383
   * - 3
     - cross-track
     - 111,383
     - 383,579
     - 213,225
   * - 3
     - along-track
     - 213,225
     - 734,300
     - 408,185

D1 is the largest of D1, S1, D2 and S2 in every pass. For any input, the
fixed-point transform differs from the same transform in double precision by
at most 3,394 at any output, and no value inside a pass reaches 2^20, well
inside the 24-bit coefficient of the transform stages. No 9/7 coefficient
exceeds 448,051 (level-2 HHH), so no input reaches the saturation at
524,287. ``make test-dwt-ref`` computes these figures and drives the sign
pattern of the worst coefficient through the fixed-point transform of each
filter, which reaches 162,614 with 5/3 and 439,932 with 9/7 within a
stripe.

Cubes and subbands
------------------

Cube (k, j) of a stripe covers segment k and pixels 32j to 32j+31 and holds
16,384 coefficients. Its index is c = 16k + j, so a stripe has B cubes. The
cube's 22 subbands, in list order t, are:

.. list-table::
   :header-rows: 1

   * - List position t
     - Level
     - Types
     - Size (bands x pixels x lines)
   * - 0 to 7
     - 3
     - tau = t (0 is LLL3)
     - 2 x 4 x 4
   * - 8 to 14
     - 2
     - tau = t - 7
     - 4 x 8 x 8
   * - 15 to 21
     - 1
     - tau = t - 14
     - 8 x 16 x 16

This is the extended Z order of Fig. 3 of the reference document: coarsest
level first, spectral-low subbands before spectral-high, and within each the
two-dimensional Z order (LL, cross-track high, along-track high, both high).

For a level-l subband of type tau with sizes ds x dx x dy, its coefficient
(s', x', y') in cube (k, j) is the level-l coefficient at band
k*n + sigma*(n/2) + s', pixel chi*(W/2) + j*dx + x' and line
alpha*(Y/2) + y'.

Coefficient words
-----------------

A stored coefficient is a 20-bit sign-magnitude word: bit 19 is the sign (1
for negative) and bits 18:0 the magnitude. Zero is stored with sign 0. A
magnitude above 524,287 is saturated to it, counted in STAT_SATURATED, and
header flag bit 2 is set in every packet of the stripe. No input reaches it
with either filter (see Lifting).

The plane count of a magnitude m is 0 for m = 0 and floor(log2 m) + 1
otherwise. The plane count of a set is that of its largest magnitude. A set
is significant at plane n when its plane count exceeds n.

LPDDR cube layout
-----------------

A cube occupies 40,960 contiguous bytes, 4 KB aligned. Its coefficients are
numbered by subband in list order, each subband starting at

* 32t for t < 8,
* 256 + 256(t - 8) for 8 <= t < 15,
* 2048 + 2048(t - 15) for t >= 15,

and inside a subband::

    i = base(t) + ((s' * (dy/2) + floor(y'/2)) * 2 + (y' mod 2)) * dx + x'

so that lines 2m and 2m+1 of one band are contiguous. Coefficient i is in
group g = floor(i / 8) at byte offset 20g, and occupies bits
[20p+19 : 20p] of the group's 160 bits, p = i mod 8, with the group's bytes
in little-endian order.

Partition order
---------------

A set is a box of the cube inside one subband. A set with spectral extent
greater than 1 splits into eight children, and one with spectral extent 1
into four. Each extent d greater than 1 is split into a first part of
ceil(d/2) and a second of floor(d/2), and an extent of 1 is not split. The
child index is c = 4*sh + 2*yh + xh, where sh, yh and xh are 1 for the
second part along bands, lines and pixels, and children are taken in
increasing c. In this geometry every extent is a power of two, so a subband
of 8 x 16 x 16 (size 2048) splits into sets of 256, 32 and 4 coefficients,
and a set of 4 (one band, two pixels, two lines) splits into four pixels. The
size classes are 1, 4, 32, 256 and 2048.

Inside a lane the coefficient store is addressed in partition order. The
leaf word address of a set of 4 is::

    w = wbase(t) + path

where wbase is 8t for t < 8, 64 + 64(t - 8) for 8 <= t < 15 and
512 + 512(t - 15) for t >= 15, and path concatenates the child indices from
the subband down to the set (most significant first: three for level 1, two
for level 2, one for level 3). The four coefficients of a leaf word are its
children c = 0..3, child c in bits [20c+19 : 20c]. The coefficient address
of a pixel is 4w + c.

Every set of 32 or more coefficients has an octree word, whose field c
(bits [5c+4 : 5c]) holds the plane count of child c. Octree words are
numbered:

.. list-table::
   :header-rows: 1

   * - Set
     - Octree word
   * - level-3 subband t
     - t
   * - level-2 subband t
     - 8 + 9(t - 8)
   * - its child c1
     - 8 + 9(t - 8) + 1 + c1
   * - level-1 subband t
     - 71 + 73(t - 15)
   * - its child c1
     - 71 + 73(t - 15) + 1 + c1
   * - its grandchild (c1, c2)
     - 71 + 73(t - 15) + 9 + 8 c1 + c2

giving 582 words. The root table holds the plane count of each of the 22
subbands, and the cube's top plane count P_top is the largest of them.

Coding algorithm
----------------

The coder keeps one queue per size class, each in list order, and the list
of significant pixels (LSP) in order of entry. A queue entry names a set by
its coefficient address (size 1), leaf word address (size 4) or octree word
(sizes 32 and above).

Initialization puts subbands 0 to 7 in the size-32 queue, 8 to 14 in the
size-256 queue and 15 to 21 in the size-2048 queue, in list order. The LSP
is empty. If P_top is 0 the cube has no passes and an empty stream.
Otherwise the planes n = P_top - 1 down to 0 are coded, each with a sorting
pass and a refinement pass::

    for n = P_top-1 downto 0:
        old = |LSP|
        for class in (1, 4, 32, 256, 2048):           # sorting pass
            for each set S in queue[class], in order:
                code(significant(S, n), context 0)
                if significant:
                    remove S from its queue
                    if S is a pixel: bypass(sign(S)); append S to LSP
                    else: codeset(S)
        pass_end()
        for i = 0 .. old-1:                            # refinement pass
            bypass(bit n of |LSP[i]|)
        pass_end()

    codeset(S):                                        # S is significant
        m = number of children of S (8, or 4 for a set of 4)
        count = 0
        for i = 0 .. m-1:
            sig[i] = significant(child i, n)
            if i == m-1 and count == 0: sig[i] is implied and not coded
            else: code(sig[i], group_context(S, i, min(count, 2)))
            count += sig[i]
        for i = 0 .. m-1:
            if sig[i] and child i is a pixel: bypass(sign); append to LSP
            elif sig[i]: codeset(child i)
            else: append child i to queue[size of child i]

A queue scan visits the entries present when the scan starts. Entries that
codeset appends during the same pass belong to smaller classes, whose scans
are already over, so they are first tested in the next pass. Significance of
all children of a group is coded before any child is processed, and a
significant child set is coded in full (depth first) before the next child.
The refinement pass visits only the pixels that entered the LSP in earlier
passes. The sign is 1 for a negative coefficient.

Passes are numbered p = 0, 1, 2 ... in coding order, p = 2(P_top - 1 - n)
for the sorting pass of plane n and p + 1 for its refinement pass. The first
refinement pass is empty but still ends with pass_end.

Contexts
--------

Context 0 codes every test of a set taken from a queue. Group contexts code
the children of a significant set, selected by the size class of the
children, the child position i and the count of significant children before
it (capped at 2):

.. list-table::
   :header-rows: 1

   * - Children
     - First context
     - Offset of child i with count k
   * - pixels (group of 4)
     - 1
     - 0 for i = 0, 1 + k for i = 1, 3 + 3(i - 2) + k for i >= 2
   * - sets of 4
     - 10
     - 0 for i = 0, 1 + k for i = 1, 3 + 3(i - 2) + k for i >= 2
   * - sets of 32
     - 31
     - same
   * - sets of 256
     - 52
     - same

There are 73 contexts. Signs and refinement bits are coded in bypass mode.
At the start of every cube each context is in state 0 with MPS 0.

Arithmetic coder
----------------

The coder is a multiplication-free binary coder with a 16-bit interval
register A, a low register L, a count cnt of bits waiting in L above its low
16 bits, one buffered byte and a count of pending 0xFF bytes. Its probability
states (Qe, next state after MPS and after LPS, MPS switch) are listed in the
coder tables chapter. Qe is at least 0x0100, so one decision shifts by at
most 7 bits and produces at most one byte. At the start of a cube A = 0xFFFF,
L = 0, cnt = 0, and there is no buffered byte and no pending byte::

    code(b, ctx):
        s = state[ctx]; q = Qe[s]
        if b == mps[ctx]:  A = A - q;  state[ctx] = NextMps[s]
        else:              L = L + A - q;  A = q
                           if Switch[s]: mps[ctx] = 1 - mps[ctx]
                           state[ctx] = NextLps[s]
        k = leading zeros of A as a 16-bit value
        A = A << k;  L = L << k;  cnt = cnt + k
        if cnt >= 8: byte_out()

    bypass(b):
        L = 2L + (b ? A : 0);  cnt = cnt + 1
        if cnt >= 8: byte_out()

    byte_out():
        lead = L >> (cnt + 8)            # nine bits: carry and byte
        L = L mod 2^(cnt + 8);  cnt = cnt - 8
        if lead == 0xFF: pending = pending + 1
        else:
            carry = lead >> 8
            if a byte is buffered: emit(buffered + carry)
            emit (0xFF + carry) mod 256, pending times;  pending = 0
            buffered = lead mod 256

A byte is final when emitted. E, the number of stream positions assigned so
far, counts the emitted bytes, the buffered byte and the pending bytes.

Pass end. Every pass ends by narrowing the interval to an aligned one, so
that the bits decided so far no longer depend on later coding::

    pass_end():
        L = (L + 0x3FFF) with bits 13:0 cleared;  A = 0x4000
        A = A << 1;  L = L << 1;  cnt = cnt + 1
        if cnt >= 8: byte_out()
        length = E + 1

The new interval lies inside the old one, and every code value in it has the
same bits down to bit 15 of L, so the first E + 1 bytes settle every decision
coded so far whatever follows them. This length is the pass's recorded
length.

Flush. At the end of a cube the coder shifts L left by 8 - cnt, runs
byte_out, then emits the buffered byte and the pending bytes with carry 0.
After a pass end this emits exactly the recorded length of that pass end.

End of a cube. Coding of a cube ends, and the coder flushes, at the first of:

* the refinement pass of plane 0 has ended (lossless);
* the refinement pass of the quality plane has ended (fixed quality; a
  cube whose top plane count does not exceed the quality plane has no
  passes, and with 9/7 the coefficients carry the gain of 3, so plane q
  stands for 2^q / 3 in units of the unscaled transform);
* a pass end whose recorded length is at or above the cube cap in bytes
  (fixed rate only; the other modes have no cap);
* E reaches the stream capacity C of the slot (slot overflow).

A pass end whose recorded length exceeds C is not recorded, and the cube is
flagged for slot overflow. The stream length of the cube is the recorded
length of its last recorded pass end, or 0 when there is none. Bytes that the
flush writes at or past the stream length are not part of the stream.

Pass records and distortion
---------------------------

Each recorded pass end gives a truncation point (length, distortion). The
distortion of a point is the sum, over the pass and all earlier passes, of
w(t) * 2 * 4^n for every pixel of subband t found significant at plane n and
for every refinement bit equal to 1 at plane n. The weights w(t) are the
squared norms of the 5/3 synthesis basis functions in quarter units, listed
in the coder tables chapter. The start point is (0, 0) with zero passes.

At cube end the points are reduced to their upper convex hull. Points are
taken in order, a point with no more distortion than the last kept point is
dropped, a kept point of equal length to the new one is replaced by it, and a
kept point is removed while the slope from its predecessor to it is not
greater than the slope from it to the new point. Slopes are compared by cross
multiplication. The start point is always kept.

Decoding a prefix
-----------------

A decoder runs the same algorithm and keeps the same coder state, including
the low 16 bits of L, which pass_end needs. It applies a decision only when
every continuation of the received bytes gives the same decision, and stops at
the first decision that is not settled, or after the number of passes in the
packet header. An equivalent rule is to decode twice, with the received bytes
followed by 0x00 bytes and followed by 0xFF bytes, and to apply decisions while
the two agree. Every prefix of a stream therefore decodes to exactly the
decisions the encoder made, up to some point.

A coefficient is reconstructed from its decoded bits, with the undecoded low
bits zero and its sign applied. The reconstruction error of every coefficient
therefore never grows as more bytes are decoded, so distortion never rises
with length.

Modes and truncation
--------------------

.. list-table::
   :header-rows: 1

   * - Mode
     - Coding ends
     - Packet payload
   * - lossless (5/3 only)
     - after plane 0
     - whole stream
   * - fixed quality
     - after the quality plane
     - whole stream
   * - fixed rate
     - at the cube cap
     - allocated length

In fixed-rate mode the lane codes each cube up to its cap. With G the
stripe budget and B the band count, the share is floor(G / B) rounded down
to a multiple of 16, the limit is the share less 48 (0 when the share is
under 48), and the cap in bytes is floor(cube_cap x limit / 4), where
cube_cap is in quarter shares. The rate allocator then chooses every payload
length of the stripe as described below. The cut may fall anywhere in the
stream, the flush included, and the prefix rule applies.

Rate allocation
---------------

A fixed-rate stripe has N = B cubes, numbered c = 0 to N - 1 in packet
order, and a budget of G bytes that counts every byte the stripe writes to
the data ring. A packet with a payload of p bytes takes 48 + u(p) bytes,
where u(p) is p rounded up to a multiple of 16. All sums below are exact
integers.

Points of a cube. The hull record gives K points P_0 to P_(K-1), with
lengths L_h and distortions D_h, and the stream length S. P_0 is (0, 0),
and lengths and distortions rise strictly from point to point. When S is
greater than L_(K-1), a tail point P_K with length S is appended. The
segment h (h at least 1) runs from P_(h-1) to P_h.

Slope bins. For an integer x of at least 1, e(x) is the position of its
leading one and m(x) is the three bits below that one, with bits below bit
0 taken as zero, so m(x) = floor(x x 2^(3 - e(x))) - 8. The quantized
logarithm is q(x) = 8 e(x) + m(x), for example q(1) = 0, q(12) = 28 and
q(1,000) = 79. A hull segment h goes into bin::

    b_h = q(D_h - D_(h-1)) - q(L_h - L_(h-1)) + 256

and the tail segment goes into bin 0. Because distortions are 64-bit and
lengths 32-bit, b_h lies between 1 and 767 and no bin is clamped. The bin
used for the segment is the running minimum a_h = min(a_(h-1), b_h), with
a_1 = b_1, so the bins of a cube never rise along its points. Two segments
of one cube can fall out of order under the quantization, and the running
minimum keeps every threshold's selection a prefix of each cube.

Histogram. For every segment h of every cube of the stripe,
u(L_h) - u(L_(h-1)) is added to bin a_h. The histogram H has 768 bins, 0 to
767, and starts at zero for every stripe. Adding padded differences makes
the sum over a prefix of a cube equal to its padded length.

Threshold. For k from 0 to 768, C(k) is the sum of H[j] over j >= k, so
C(768) = 0. The threshold T is the smallest k for which 48N + C(k) <= G.
When 48N > G no k qualifies, T is 768 and the stripe is over budget. The
leftover is R = G - 48N - C(T), or 0 for an over-budget stripe.

Cut of a cube. P_0 counts as being in every bin. The base length l_c of
cube c is the length of its last point whose bin a_h is at least T, and its
extent E_c is the length of its last point whose bin is at least T - 1 (for
T = 0, the last point, which is S). Thus l_c <= E_c <= S.

Grant. Cubes take the leftover in cube order. With R_0 = R::

    p_c = min(E_c, u(l_c) + 16 floor(R_c / 16))
    R_(c+1) = R_c - (u(p_c) - u(l_c))

The payload length of cube c is p_c, and its packet length is 48 + u(p_c).
Cube c therefore fills its own padding with stream bytes as far as its
extent allows, and then takes whole 16-byte steps of the leftover into its
segments of bin T - 1, the last of them cut inside its pass.

Packets. Every packet of an over-budget stripe has header bit 4 set and an
empty payload (the rules above give p_c = 0). Otherwise bit 4 is clear.
Lossless and fixed-quality stripes send every stream whole and never set
bit 4.

Outcome. A stripe that is not over budget writes G - R_N bytes, never more
than G. When its cubes hold more than the budget, that is when the sum of
48 + u(S) over its cubes exceeds G, T is at least 1, bin T - 1 holds more
than R, and the grant leaves R_N below 16, so the stripe writes at least
G - 15 bytes (97% of budgets of 500 bytes or more). A stripe whose cubes
hold less sends every stream whole, because T is then 0.

Region-of-interest priority
---------------------------

Each cube c = 16k + j of a stripe has a priority w from 0 to 3, bits
2j + 1:2j of the job's CUBE_PRIORITY_k (interface chapter). The job's table
is copied at START, and each stripe keeps the table of its own job. A table
of zeros gives the coding of a job without priorities, byte for byte. The
packet header carries w in every mode.

Fixed rate. With N = B cubes in the stripe and S the sum of 2^w over them,
the cap of a cube of priority w in quarter shares is::

    cap_w = floor(cube_cap x 2^w x N / S)

and its cap in bytes is floor(cap_w x limit / 4), with the limit of "Modes
and truncation". S lies between N and 8N, so cap_w is at most 8 x 255 and
the sum of the caps over the stripe is at most N x cube_cap. With every
cube at the same priority, cap_w equals cube_cap. The four values depend
only on the job's table, B and cube_cap, so they are the same for every
stripe of the job.

Each hull segment h of a cube of priority w goes into the shifted bin::

    b'_h = min(b_h + 16 w, 767)

and the running minimum is taken over the shifted bins, a_h = min(a_(h-1),
b'_h) with a_1 = b'_1. The tail segment stays in bin 0. The histogram, the
threshold, the cut of each cube and the grant then follow "Rate allocation"
unchanged, with a_h from the shifted bins both in the histogram and in the
cut. The hull record itself is not changed. Weighting the distortions of a
cube by 4^w raises the logarithm of each segment's slope by 2w, 16w in bin
units, so the shift is that weighting, quantized. A shifted bin never falls
below the unshifted one, and the clamp keeps the histogram at 768 bins.

Fixed quality. Coding of a cube of priority w ends after plane
max(0, q - w) instead of the quality plane q.

Lossless. The priority has no effect but is carried in the header.

Lossless bound
--------------

A set is tested from a queue at most once per pass and coded as a child at
most once. A cube has 21,062 sets of four or more coefficients or single
pixels, and at most 19 planes. This gives at most 19 x 21,062 + 21,062
context decisions of at most 7 bits each, 16,384 signs and 16,384 x 18
refinement bits, and at most 2 bits per pass end, so a stream never exceeds
407,509 bytes. With the 1,024-byte hull record a lossless slot must hold
409,600 bytes (100 pages of 4 KB), and START refuses a lossless job with a
smaller slot.

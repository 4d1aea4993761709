Datapath
========

The detector estimates the activity γ̂ of K users from the sample covariance
Σ_y by coordinate descent on the maximum-likelihood cost. One coordinate
update for user k computes b = Σ⁻¹a_k, c = a_kᴴb and q = bᴴΣ_y b, moves γ̂_k by
d, and applies the rank-1 correction of Σ⁻¹ that belongs to that move. This
chapter defines every arithmetic step exactly. The bit-accurate model and the
RTL implement this text, and a disagreement between the two is settled here.

Algorithm
---------

With Σ⁻¹ = I/σ² and γ̂ = 0 at the start of a job, sweep i (from 1) visits the
users in the order p = (2i − 1)·j mod K for j = 0 … K − 1. Because K is a power
of two and 2i − 1 is odd, every user is visited exactly once a sweep. The
sequencer keeps the user index as a running sum of 2i − 1 in log2 K bits.

For user k:

#. b = Σ⁻¹a_k and c = Re(a_kᴴb).
#. q = bᴴΣ_y b and e = (q − c)/c².
#. f = γ̂_k + e. If f ≥ 0 then d = e and γ̂_k ← f, otherwise d = −γ̂_k and
   γ̂_k ← 0.
#. Σ⁻¹ ← Σ⁻¹ + g·bbᴴ with g = −d/(1 + d·c).

The sign of g differs from the formula printed in the reference paper
("Coordinate descent activity detection architecture", section III-B), which
adds d·bbᴴ/(1 + dc). Adding d·aaᴴ to Σ changes its inverse by
−d·Σ⁻¹aaᴴΣ⁻¹/(1 + d·aᴴΣ⁻¹a) (Sherman–Morrison), so the printed sign makes Σ⁻¹
drift away from the inverse of the model covariance. In double precision a
default job with the printed sign passes 2²⁰ in Σ⁻¹ within the first sweep.
We use the minus sign everywhere, and the double-precision model checks Σ⁻¹
against a direct inverse after every update (``make model-check``).

Signatures use the 45°-rotated QPSK codebook {1, j, −1, −j}. Chip code n
(two bits) stands for a = jⁿ, so a multiply by a or by its conjugate is a
swap of the real and imaginary parts and a sign change:

====  =====  =============  ================
code  a      a·x            Re(conj(a)·x)
====  =====  =============  ================
0     1      (re, im)       re
1     j      (−im, re)      im
2     −1     (−re, −im)     −re
3     −j     (im, −re)      −im
====  =====  =============  ================

Number formats
--------------

Every node is a two's complement integer with an implied binary point. Sn.f
is a signed number of n integer bits (sign included) and f fraction bits, Un.f
an unsigned one. Complex nodes use the format for each part.

=============================  ===========  =========================================
node                           format       note
=============================  ===========  =========================================
chip code                      2 bits       a = jⁿ
sample y                       S9.0         sample variant
Σ_y                            S15.0        diagonal imaginary part is zero
Σ⁻¹                            S4.33        37 bits a part
1/σ²                           U3.29        descriptor field
b                              S6.26        32 bits a part
h = g·b_row                    S10.28       38 bits a part
c                              S14.26       exact, cannot overflow
q = bᴴΣ_y b                    S24.16       23 magnitude bits
1/c², 1/(1 + dc)               32-bit       mantissa and shift, see below
e, d                           S19.22
γ̂, thresholds                  U17.22       39 bits, one 2048x39 macro
g                              S22.30
=============================  ===========  =========================================

The widths of Σ_y, Σ⁻¹, the samples, the chips and the integer part of q are
set by the requirements. The other widths come from the word-length study,
which sized b, h and g at the corners of the run-time range, where the
removal of an overestimated user is the most sensitive step. The widths
assume an input level at which the samples have an RMS of about 16 LSB a
part, so that σ² is a fraction of an LSB² (see the word-length study).
Inputs several times stronger lose fraction bits in b, h and q. The
interface chapter gives the range of levels in which the detection figures
hold (section Input level).

Rounding and saturation
-----------------------

Two operators are used throughout, on integers:

* rnd(v, s) drops s fraction bits with round half up: floor((v + 2^(s−1))/2^s)
  for s > 0, and v·2^(−s) for s ≤ 0. Ties go towards +∞ for both signs, which
  costs one adder.
* sat_W(v) clamps v to [−2^(W−1), 2^(W−1) − 1]; the unsigned γ̂ clamps to
  [0, 2^39 − 1]. Every clamp that changes a value sets the job's SATURATED
  flag.

Sums are exact unless a rounding is named. Their order therefore never
matters, and the RTL may use any adder tree.

One update, exactly
-------------------

All quantities below are the integers of the formats above.

**Start of a job.** Σ⁻¹(r, r) = inv_sigma2·2⁴ for r < L and zero elsewhere,
so the initial value needs no rounding. γ̂ reads as zero throughout sweep 1.
No rank-1 correction is pending.

**Rank-1 correction of the previous user (fused pass).** When the previous
update left a pending correction (g ≠ 0) with vector b_prev, each row r < L
first forms

  h_r = sat_38(rnd(g·b_prev,r, 28))      (each part; g is real)

and every stored element (r, j), r ≤ j < L, becomes

  P = h_r·conj(b_prev,j),   S'(r, j) = sat_37(S(r, j) + rnd(P, 21)).

On the diagonal only the real part is formed,
S'(r, r) = sat_37(S(r, r) + rnd(Re(h_r)·Re(b_r) + Im(h_r)·Im(b_r), 21)), and
the imaginary part stays zero. The lower triangle is never stored: element
(j, r) is conj(S'(r, j)), the conjugate of the saturated upper element. The
negation is exact, one bit wider than the stored part, so an imaginary part
of −2³⁶ mirrors to +2³⁶.
Without a pending correction S' = S and nothing is written.

**b and c.** With the full Hermitian matrix S' (S'(j, r) = conj(S'(r, j)) for
j < r):

  b_r = sat_32(rnd(Σ_j S'(r, j)·a_j, 7)),   c = Σ_r Re(conj(a_r)·b_r).

**q.** With the upper triangle of Σ_y, each row's sum doubles the off-diagonal
terms instead of visiting the lower triangle:

  t_r = Σ_{r ≤ j < L} m_rj·Σ_y(r, j)·b_j,   m_rr = 1, m_rj = 2 for j > r,

  q = sat_40(Σ_{r<L} rnd(Re(conj(b_r)·t_r), 36)).

Each row's product is rounded before the sum, and the sum is saturated once.

**Reciprocal.** recip(x) of a positive integer x returns a mantissa m and
an exponent n. With n = bitlength(x) − 1, the top 32 bits of x are
xt = floor(x·2^(31 − n)) (a truncation when n > 31, exact otherwise), and
m = floor((2⁶³ − 1)/xt). Then 2³¹ ≤ m < 2³² and 1/x ≈ m·2^(−(n + 32)).

**e.** If c ≤ 0 the update is rejected (see below). Otherwise, with
(m, n) = recip(c²) and N = q·2¹⁰ − c,

  e = sat_41(rnd(N·m, n + 32 − 48)).

**Clamp.** f = γ̂_old + e. If f ≥ 0, γ̂_new = min(f, 2³⁹ − 1) and
d = γ̂_new − γ̂_old; otherwise γ̂_new = 0 and d = −γ̂_old. The minimum can only
bind when e has saturated or γ̂ is near its top, and it sets SATURATED.

**g.** If d = 0 then g = 0 and no division runs. Otherwise
D = 2⁴⁸ + d·c. If D ≤ 0 the update is rejected. Otherwise, with
(m, n) = recip(D),

  g = sat_52(rnd(−d·m, n + 32 − 56)).

Forcing γ̂ to zero when f < 0 is the clamp of the algorithm, not a
saturation, so it does not set SATURATED.

**Rejection.** A rejected update (c ≤ 0 or D ≤ 0) keeps γ̂_new = γ̂_old,
counts d as zero, sets g = 0 and raises the job's REJECTED flag. The
update still writes γ̂_new to the γ̂ store, as every update does; in sweep 1
γ̂_old is the zero read, so a rejected update there writes zero. A
saturation met before the rejection still sets SATURATED: q for either
cause, and e or the γ̂ clip when D ≤ 0 rejects the update.

**Pending correction.** The update leaves g and its b pending for the next
fused pass when g ≠ 0. Across a sweep boundary the correction carries into
the first user of the next sweep. The last user's correction is dropped
when the job ends.

Sample variant
--------------

The sample top forms Σ_y from the antenna samples itself. Each 16-bit part x
of a stream beat becomes the S9.0 sample y = sat_9(rnd(x, s)), with s the
descriptor's sample shift (rnd(x, 0) = x). With y_m,r the sample of row r
and antenna m, the accumulator

  A(r, j) = Σ_m y_m,r·conj(y_m,j),   r ≤ j < L,

is exact. A part of one product is at most 2·2¹⁶ in magnitude, so a part of
A needs 27 bits at M = 256. On the diagonal only the real part, Σ_m \|y_m,r\|²,
is formed. After the last antenna each part is scaled once,

  Σ_y(r, j) = sat_15(rnd(A(r, j)·inv_m, 16)),

with inv_m the descriptor's 1/M in U0.16, and the imaginary part of the
diagonal is zero. The block takes inv_m as given; software normally writes
round(2¹⁶/M). Every clamp that changes a value, of a sample or of Σ_y, sets
SATURATED, as in the covariance variant.

Sweep control
-------------

Each sweep tracks the largest \|d\| of its updates, the number of rejected
updates, and the number of users whose γ̂ is above the decision threshold
(γ̂ > threshold). The count is kept by comparing each user's γ̂_old and
γ̂_new with the threshold, with γ̂_old taken as zero in sweep 1. At the end
of sweep i a convergence record is written. The job stops after the sweep
limit, or earlier when the sweep's largest \|d\| is at or below the
early-exit threshold. EARLY_EXIT is set only when the job stops before the
sweep limit, so a job whose last allowed sweep also meets the threshold does
not set it.

List scan
---------

At the end of a job the result writer's list scan reads the context's γ̂
store once, in ascending signature order, one word a cycle, and groups the
words into users of S = 2^J signatures by the rule of the interface chapter
(section Users and signatures). S comes from the parameters of the job whose
list is scanned, so the two contexts may scan with different S.

The scan has a read stage, a compare stage and an entry stage. In the
compare stage we compare the word from the RAM with the decision threshold,
with the largest γ̂ of the user in hand and with its second largest, all
three at once, and a multiplexer then picks the user's new largest, second
largest, data value and count. A word greater than the largest takes its
place and pushes the old largest into second place. A word equal to the
largest becomes only the second largest, so a tie keeps the lower index. The
first signature of a user loads the four values instead of updating them,
which is why a scan cut short by an abort or a bus error leaves nothing
behind for the next one.

In the cycle after a user's last signature leaves the compare stage, its
entry goes to the list FIFO if its count of signatures above the threshold
is not zero, which is the same as its largest γ̂ being above the threshold.
At S = 4 with a threshold of 1,000, for example, a user whose signatures
hold 999, 1,002, 1,500 and 1,200 is listed with data value 2, count 3,
largest γ̂ 1,500 and second largest 1,200. At S = 1 the count is still kept
(it is 0 or 1), but the entry's data value and count are masked to zero, and
the second largest is zero because every signature is a user's first. An
S = 1 entry is therefore release 1.1's, bit for bit.

An entry leaves at the stage where release 1.1 pushed it, so the scan takes
the same cycles at every S. A read is issued only while the list FIFO has
room for it and for every read ahead of it, each counted as a possible
entry, as before. The completion entry's active count, its list count and
the LIST_OVERFLOW flag count users, while the convergence records go on
counting signatures above the threshold.

Cell-free combining
-------------------

A cell-free job estimates one γ̂ per user from the covariances of B access
points. AP b has its own Σ_b = Σ_k γ_k β_kb a_k a_kᴴ + σ_b² I, and the job
minimizes Σ_b ω_b (log det Σ_b + tr(Σ_b⁻¹ Σ̂_b)) over the users' γ. Each AP's
state sits in a bank: its Σ⁻¹ triangle (all banks share the one 1R1W
memory, with the bank in the top address bits), its written flags, which
give I/σ_b², its Σ_y triangle, its β column and its pending rank-1 update.
The a registers, the γ̂ store and the scalar accumulators stay with the
context.

**The step.** For user k with cluster C_k (the APs with β_kb > 0), each AP
gives c_b and q_b exactly as an ordinary update does on its own bank. The
exact minimum of the cost along γ_k is a root of a polynomial of degree
2|C_k| − 1, which has no closed form, so we take

  e = Σ_b ω_b β_kb (q_b − c_b) / Σ_b ω_b β_kb² c_b²,

d = max(e, −γ̂_k) and, for every AP of the cluster,
g_b = −d β_kb / (1 + d β_kb c_b). With one AP this is the exact minimum of
the single-AP update. It is zero exactly where the derivative of the cost
along γ_k is zero, so the sweeps settle where exact coordinate descent
settles, and it is a weighted mean of the per-AP minima
(q_b − c_b)/(β_kb c_b²), between the smallest and largest of which the exact
minimum also lies. The double-precision model runs both the step and the
exact minimum (make roc compares them).

**Exactly.** In the integers of the formats above, with ω and β in U1.15
(1.0 = 2¹⁵) and the sums taken over the cluster in AP order:

  w1_b = ω_b·β_b,   w2_b = rnd(w1_b·β_b, 15),

  N = Σ_b rnd(w1_b·(q_b·2¹⁰ − c_b), 30),   H = Σ_b rnd(w2_b·c_b, 30)·c_b.

If any c_b ≤ 0, or if H = 0 because every term rounds to zero (a very small
β), the update is rejected. Otherwise, with (m, n) = recip(H),
e = sat_41(rnd(N·m, n + 32 − 48)), and the clamp gives d and γ̂_new as for
one AP. If d ≠ 0, each AP of the cluster forms dβ_b = rnd(d·β_b, 15) and
D_b = 2⁴⁸ + dβ_b·c_b. If any D_b ≤ 0 the update is rejected. Otherwise,
with (m_b, n_b) = recip(D_b),

  g_b = sat_52(rnd(−dβ_b·m_b, n_b + 32 − 56)).

At ω = β = 1.0, w1 = w2 = 2³⁰ and dβ = d, so every line reduces to the
single-AP update bit for bit. N and H are wide enough never to saturate. A
rejected update keeps γ̂ and every bank's Σ⁻¹, and sets g_b = 0 for every AP.

**Pending corrections.** The fused pass of bank b for user k applies bank
b's own pending correction, left by the last user whose cluster held bank b,
however many users and sweep boundaries ago. After the update, every bank of
the cluster holds (g_b, b_b) pending, or nothing when g_b = 0, and banks
outside the cluster keep theirs. All are dropped with the job.

**Empty clusters.** A user whose β are all zero gets no passes. In sweep 1
its γ̂ is written as zero, one write that counts as its visit, and later
sweeps skip it. Without that write the γ̂ store would keep an earlier job's
estimate, and the list scan would report it.

**Pass order.** For a user with cluster banks b_1 … b_C the context issues
F_1 … F_C (the fused passes), then c_1, Y_1, …, c_C, Y_C (each bank's c
token and Σ_y pass). H is complete after c_C and its reciprocal forms during
Y_C. N is complete when Y_C's q has drained, and then come e, the clamp and
the C divisions of the g_b, which the divider takes one after the other.
One context now issues fused passes back to back, and F_2's first token would
reload accumulators that F_1's finalize still needs, so the b registers, the
mirror accumulators and the row sums are kept per bank, not per context.
The budget at L = 100 is about 211, 320 and 580 cycles at C = 1, 2 and 4,
against a limit of 130·C + 95 (the README gives the measured figures). Every bank of the cluster
has each stored element read once and written at most once in the update,
and the other banks are not touched.

**Scalar element.** Each context's scalar element forms q from every Σ_y
pass, then e, the clamp and d. Its combining unit (dmn_scalar_combine) keeps
the c of every cluster position and forms w1, w2, u, N, H, recip(H), dβ, D,
recip(D) and g. One shared multiplier and the divider take H, N·m, D and g
in turn, and the weights, u, N and dβ have multipliers of their own. For a
cluster of one AP at ω = β = 1.0, −c·m is formed from recip(H) during the
pass, so e needs one multiply after the last q, as in release 1.2. With ω
or β below 1.0 the N multiply has to come first, and with β below 1.0 the
dβ multiply also comes before D. Each of these is a three-stage product
that is rounded before the next product uses it, so neither can be folded
into the product that follows, and a cluster of one pays 3 cycles for
each. The e multiply of a cluster of one takes N straight from the N
multiplier, a cycle ahead of the N sum register.

Pass schedule
-------------

The sequencer issues one token per Σ⁻¹ or Σ_y wordline, and every unit
acts on a token at a fixed number of cycles after its issue. One update of
one user is four passes, always in this order: the fused pass (W wordline
tokens and the finalize token), the c token, which also reads the next
user's chips, and the Σ_y pass (W tokens). A job begins with a lone chip
load token. Within one context the passes keep the spacing that the
pipeline needs: the c token issues at least 6 cycles and the Σ_y pass at
least 10 cycles after the finalize token (b is final one cycle after the
finalize token's sum stage), and the first fused pass at least 10 cycles
after the chip load (the chips land one cycle after the load token's
chip stage). The next fused pass waits for the scalar's g.

With two contexts the engine interleaves whole passes of both jobs on the
one array, tree and Σ⁻¹ port. Each context has its own sequencer, scalar
element and a registers, and each bank its own Σ_y triangle, column
registers (b, the mirror accumulators and the row sums) and share of the
Σ⁻¹ memory. An ordinary job in context 0 uses bank 0 and one in context 1
bank NBANKS − 1. A pass arbiter grants one pass at
a time, in the cycle it is requested, so a context alone never waits. When
both contexts wait they take turns. The next pass may issue in the cycle
after the last token of the previous one, whatever its context, so one
context's drain, finalize and scalar tail run under the other's passes. At
L = 100 (W = 64) the steady state is

.. list-table::
   :header-rows: 1

   * - slot
     - tokens
     - under it
   * - context 0 fused pass and finalize
     - 65
     - context 1 scalar tail and h forming
   * - context 1 fused pass and finalize
     - 65
     - context 0 drain and b finalize
   * - context 0 c token and Σ_y pass
     - 65
     -
   * - context 1 c token and Σ_y pass
     - 65
     - context 0 q drain, scalar tail and h forming

so a pair of updates, one of each context, takes 260 cycles. Below about
L = 56 the scalar tail of one context is longer than a pass of the other,
and the pair takes longer than 4W + 4 cycles. It stays well inside 2L + 25
cycles an update.

Back-to-back passes of different contexts and modes are safe because every
shared resource is used at one stage by every mode that uses it. The table
counts stages from the token's issue (stage 0); the sum stage is 13 on the
full build and 12 on the small build.

.. list-table::
   :header-rows: 1

   * - resource
     - stage
     - modes
   * - lane multipliers
     - 4
     - fused, Σ_y, build, scale
   * - adder tree input
     - 9
     - fused, finalize, c, Σ_y, chip load
   * - Σ⁻¹ write port
     - 9
     - fused, build
   * - Σ⁻¹ read port
     - 6
     - fused, build
   * - Σ⁻¹ read port (scale)
     - 2
     - scale
   * - row broadcast, h select
     - 0
     - fused
   * - row broadcast, b select for q
     - sum − 1
     - Σ_y
   * - scalar input
     - sum
     - c, Σ_y

The scale pass reads the accumulator early, so that it reaches the operand
stage with the other modes. It is the one mode off its resource's stage.
Build and scale passes come from the covariance builder and are never
delayed, because the stream must keep one beat a clock. While a frame is
open, the builder gives the arbiter a window, the number of cycles before
its next pass could issue: L − r + 1 while the source sends antenna beats,
where r beats of the antenna are already taken, one in the cycle a pass
starts, and zero while a build or scale pass issues and from a frame's last
beat until its scale pass has issued. The arbiter grants a pass only if its
last token, plus the scale pass's four-cycle lead, comes before the window
ends. At L = 100, for example, the window after a build pass is about
L − W + 1 = 37 cycles, and no fused or Σ_y pass fits, so a context that
sweeps pauses for most of the other's fill. Without a window the arbiter
grants a context that keeps asking within one pass of the other, at most
W + 1 cycles after it asks.

A source may stop in the middle of a frame, or before its first beat, and
wait for the job in the other context to complete. To keep that job going,
the builder releases the window once the source has offered no beat for 16
cycles while no build or scale pass is owed and a pass of the other context
waits outside the window. The release is a register, so no beat is taken in
a cycle in which the arbiter grants on it. While released, smp_tready is
low. When the source offers a beat again, the release ends in the next
cycle, and the builder's room (and with it smp_tready) waits until the pass
in flight would end before the build of the current antenna, which the
arbiter reports as its remaining issue slots being at most the window. The
build then issues on time, so the y buffers keep their two-antenna slack at
every L. With one context, or a job alone, nothing waits outside the window
and the release never happens. The interface chapter gives the bound on
smp_tready seen by the source.

A pass's first token loads, and never adds to, every mirror accumulator and
row sum it touches, so no partial sum of an aborted pass of either context
reaches a later one. An abort removes every token of its context from every
stage and clears its sequencer and scalar element, and the other context
runs on as if nothing had happened.

Word-length study
=================

Every node of the datapath is a fixed-point number (see the datapath chapter,
section Number formats). The widths of the chips, the samples, Σ_y, Σ⁻¹ and
the integer part of q are set by the requirements. This chapter checks all
formats against a double-precision model of the same algorithm, with the
method of the reference paper ("Coordinate descent activity detection
architecture", section III-C). We look at one node at a time. The integer
bits come from the largest value the node takes in the double model, and the
fraction bits from the equal-error probability of the double model with only
that node rounded.

The requirements ask for two attempts at the widths. The first attempt found
h, g and the fraction of q too narrow, so the second attempt widened them
(section Second attempt). Figures of the first attempt are kept as they were
measured and are marked as such. Both attempts measured fraction bits on the
default scenario only, and a rerun of the method at the corners of the
run-time range widened b, h and g once more (section Corners of the run-time
range). The datapath chapter gives the formats of that rerun.

The figures of the first attempt were produced by ``make wordlength`` (the
study, 10 trials of the default scenario) and ``make roc`` (the equal-error
target, 100 trials), unless another command is named next to them. For the
second attempt, only the parts named in section Second attempt were rerun,
each with the command given there. All runs use fixed seeds. The script and
the make targets now run the present formats, so a rerun repeats the last
table of section Corners of the run-time range, the figures of section
Input level and the node maxima, which come from the double model alone. The figures of the two
earlier attempts were measured with the formats of their time and are kept
as a record, which the present make targets do not repeat.

Scenario
--------

The default scenario is the one of the requirements.

=====================  ==================================================
parameter              value
=====================  ==================================================
users K                2048
signature length L     100
antennas M             196
activity               each user active with probability 0.1
chips                  {1, j, −1, −j}, uniform and independent
channel                Rayleigh block fading, CN(0, 1) per antenna and user
user SNR               log-normal, 10 dB mean and 3 dB standard deviation
sweeps                 6, in the order of the datapath chapter
=====================  ==================================================

The received block is Y = Σ_k √γ_k·a_k·h_kᵀ + Z, with h_k of M independent
CN(0, 1) gains and Z white with power σ². The SNR of an active user,
γ_k/σ², is drawn in dB from a normal distribution with a mean of 10 dB and a
standard deviation of 3 dB, which stands for the spread that open-loop power
control leaves. We need the spread because with equal power at 10 dB the
double model reaches an equal-error probability of only 3·10⁻⁵ over 20
trials at M = 196, about one error, which cannot resolve a 10% difference
(``python3 dv/model/roc.py --shadowing 0 --trials 20``).

A block AGC scales the L × M samples so that their RMS is 16 LSB a part. The
scaled samples are rounded half up and saturated to S9.0, and Σ_y is formed
as the sample variant forms it: the exact sum of y_r·conj(y_j) over the
antennas, scaled by 1/M = round(2¹⁶/M) in U0.16, rounded by 16 bits and
saturated to S15.0. The noise power is taken as known, so 1/σ² is
round(2²⁹/σ²) of the scaled noise power, in U3.29. In the default scenario
this gives σ² between 0.17 and 0.23 LSB² and a Σ_y diagonal near 512. The
input level is part of the formats, and section Input scaling shows why we
chose it.

Detection compares γ̂_k/σ² with one threshold for all trials. The miss and
false-alarm probabilities are averaged over the trials as in the reference
paper (section II), and the equal-error probability is read where they
cross, by linear interpolation between neighbouring thresholds.

Integer bits
------------

The table lists the largest magnitude of each node (either part of a complex
node) in the double model. One job was run for each of 18 shapes that span
the run-time range (K of 256 and 2048, L of 32, 100 and 128, M of 16, 196 and
256), and 10 jobs of the default scenario. Bits are the integer bits needed,
sign included for signed nodes.

The last two columns give the integer bits of the format in each attempt.

======================  ==========  ============  ====  ===========  ====  =====  ======
node                    range max   at K, L, M    bits  default max  bits  first  second
======================  ==========  ============  ====  ===========  ====  =====  ======
Σ⁻¹                     6.05        2048,128,16   4     5.99         4     4      4
b                       11.4        2048,128,16   5     12.3         5     8      8
c                       780         2048,128,16   11    605          11    16     16
t, row sum of Σ_y·b     29,550      2048,128,16   16    12,555       15    32     32
q, one row term         2.18·10⁵    2048,128,16   19    98,864       18
q                       4.05·10⁶    2048,128,16   23    2.70·10⁶     23    24     24
e, d                    785         2048,32,16    11    351          10    19     19
γ̂                       785         2048,32,16    10    351          9     17     17
g                       2.24·10⁵    256,100,256   19    18,190       16    18     20
h                       106         256,100,256   8     1.31         2     5      8
======================  ==========  ============  ====  ===========  ====  =====  ======

The double model does not depend on the formats, and a rerun for the second
attempt gave the same maxima
(``python3 dv/model/wordlength.py --part maxima``).

The reciprocals need no integer bits of their own because they carry an
exponent. Over the range, 1/c² ran from 1.6·10⁻⁶ to 6.4·10⁵ and 1 + dc went
as low as 3.2·10⁻⁴. With this input level, 1/σ² ran from 0.29 to 6.1.

The largest g and h come from one event. When a later sweep removes a user
that an earlier one overestimated, d = −γ̂ and 1 + dc = 1/(1 + γ̂c₀), where c₀
is the c the user would have without its own estimate. With γ̂c₀ in the thousands,
g = γ̂(1 + γ̂c₀) and h = g·b grow far past the rest of the job.

Fraction bits
-------------

Each row rounds one node to the given number of fraction bits (round half
up) in an otherwise double model. The table is that of the first attempt,
and "as is" is the fraction of the first attempt. The reciprocals 1/c² and
1/(1 + dc) are rounded to the given number of mantissa bits. The q node is rounded row by
row before the sum, as the datapath does. The rank-1 term is formed on the
upper triangle and mirrored, as in the datapath, so that a rounded h keeps
Σ⁻¹ Hermitian. The reference is the double model on the same 10 trials,
with an equal-error probability of 0.02591. Each entry is the ratio of the
equal-error probabilities, and a ratio above 1.02 is marked ✗.

==============  ========  ========  ========  ========  ========
node            fraction  −8 bits   −4 bits   as is     +4 bits
==============  ========  ========  ========  ========  ========
Σ⁻¹             33        1.412 ✗   1.033 ✗   1.000     1.000
b               22        5.983 ✗   1.312 ✗   1.010     1.005
h               25        6.247 ✗   1.405 ✗   0.989     1.000
q (row terms)   12        16.76 ✗   1.838 ✗   1.018     1.000
e, d            22        1.000     1.000     1.000     1.000
γ̂               22        1.000     1.000     1.000     1.000
g               30        1.354 ✗   1.018     1.000     1.000
1/c²            32        1.000     1.000     1.000     1.000
1/(1 + dc)      32        1.000     1.000     1.000     1.000
==============  ========  ========  ========  ========  ========

With every node at its format at once, the ratio was 1.002 on the same
trials. Ten trials resolve a change of a few percent at best, so the rows
near 1.02 are within the noise of the run.

For the second attempt the rows of q, h and g were rerun
(``python3 dv/model/wordlength.py --part fractions --node q_terms --node h
--node g``). The h and g rows came out as above. The q row now starts from
the 16 fraction bits of the second attempt:

==============  ========  ========  ========  ========  ========
node            fraction  −8 bits   −4 bits   as is     +4 bits
==============  ========  ========  ========  ========  ========
q (row terms)   16        1.838 ✗   1.018     1.000     1.000
==============  ========  ========  ========  ========  ========

The all-at-format row was not rerun for the second attempt.

Input scaling
-------------

The fraction bits above only hold at one input level, because nearly every
node scales with it. The study therefore also ran the bit-accurate model
at three AGC targets on the same 10 trials. The second attempt was rerun
with ``python3 dv/model/wordlength.py --part scaling``.

========  =========  ============  =======  =====  ==============  ==================
AGC RMS   attempt    bit-accurate  double   ratio  SATURATED jobs  jobs with clipping
========  =========  ============  =======  =====  ==============  ==================
16        first      0.02634       0.02591  1.016  0               0
32        first      0.02639       0.02591  1.019  0               0
64        first      0.04901       0.02591  1.891  6               10
16        second     0.02683       0.02591  1.035  0               0
32        second     0.02732       0.02591  1.054  0               0
64        second     0.03543       0.02591  1.367  1               10
========  =========  ============  =======  =====  ==============  ==================

Ten trials do not separate 16 from 32 LSB, and the first and second rows at
16 LSB differ by about one error, but 100 trials do separate them (section
Equal-error target). With the formats of the first attempt the bit-accurate
model reached 0.01955 at 32 LSB against 0.01769 for the double model, a
ratio of 1.105 that missed the target, and four jobs raised SATURATED
(``python3 dv/model/roc.py --agc-rms 32``). At 64 LSB the noise power in LSB²
is 16 times that at 16 LSB, so b and Σ⁻¹ lose four fraction bits of signal,
and six of the ten jobs saturate. At 16 LSB the maxima of Σ⁻¹ and q also fill
their integer parts, as the requirements intend (q needs 23 integer bits with
the sign, close to the 23 of the reference paper). We therefore use 16 LSB,
and a system that drives the detector should keep its samples near that
level. Section Input level repeats these runs with the present formats.

Equal-error target
------------------

``make roc`` runs 100 trials of the default scenario (seeds 1000 to 1099,
20,246 active users) through the bit-accurate model and the double model.
It was rerun for the second attempt, together with
``python3 dv/model/roc.py --agc-rms 32`` for an input level twice the
intended one.

==================================  =======================  ===============
model                               equal-error probability  threshold (σ²)
==================================  =======================  ===============
bit-accurate, first attempt         0.01818                  0.905
bit-accurate, second attempt        0.01795                  0.909
double                              0.01769                  0.902
double, on the rounded Σ_y          0.01791                  0.903
bit-accurate, second, 32 LSB        0.01920                  0.929
double, 32 LSB                      0.01769                  0.902
double, on the rounded Σ_y, 32 LSB  0.01770                  0.901
==================================  =======================  ===============

The target is an equal-error probability at most 1.10 times that of the
double model. The first attempt reached a ratio of 1.028 and the second
attempt reaches 1.015, so the target is met. Rounding the samples and Σ_y
accounts for 1.2% (fourth row) and the datapath for the rest. At 32 LSB the
second attempt reaches 1.085, which also meets the target, where the first
attempt reached 1.105. No job of either run raised SATURATED or REJECTED,
and no sample or Σ_y word was clipped.

Conclusions of the first attempt
--------------------------------

At an input level of 16 LSB the formats of Σ⁻¹ (S4.33), b (S8.22) and c
(S16.22) are confirmed. Σ⁻¹ uses all of its integer bits and needs its 33
fraction bits. b has 3 spare integer bits and c has 5. The integer part of q
(23 magnitude bits) is what the study needs.

Three formats are narrower than the study asks for, and the chapter lacks one
condition:

* h. S5.25 holds ±16, and the removal of an overestimated user drives h to
  106 in the run-time range (K = 256, L = 100, M = 256), which needs 8
  integer bits. The fraction bits are right. When h saturates, Σ⁻¹ no longer
  matches γ̂ and the job can diverge into c ≤ 0 rejections and q saturation
  (``python3 dv/model/gen_job.py --build full --K 256 --L 100 --out DIR``
  reports 927 rejections).
* g. S18.30 holds ±131,072. The default scenario needs 16 integer bits, but
  the same removal needs 19 over the range.
* q. Its 12 fraction bits cost 1.8% in the study and 16 bits cost nothing.
  For a user that is already fitted, q is close to c, but q keeps 10 fraction
  bits fewer than c, so the rounding of q sets the error of e = (q − c)/c².
  The margin shrinks as the input level rises (section Input scaling).
* The input level. The fraction bits of b, q and Σ⁻¹ are only sufficient with
  σ² near 0.2 LSB², which the datapath chapter does not state.

Some formats are wider than needed. e and d (S19.22) need 11 integer bits,
and 14 fraction bits did as well as 22 in this study. γ̂ (U17.22) needs 10
integer bits, the row sums t have 16 spare bits, and the reciprocals lose
nothing with a 24-bit mantissa. We leave them as they are because they cost
little and leave room for higher SNR or activity than the default.

Second attempt
--------------

The second attempt widens the three formats and states the input level in
the datapath chapter (section Number formats).

=====  ==============  ===============  ===============================
node   first attempt   second attempt   reason
=====  ==============  ===============  ===============================
h      S5.25           S8.25            8 integer bits over the range
q      S24.12          S24.16           1.8% for 12 fraction bits
g      S18.30          S20.30           19 integer bits over the range
=====  ==============  ===============  ===============================

The rounding shifts of h, of the rank-1 term and of g are unchanged. The row
terms of q are rounded by 28 bits instead of 32, and the numerator of e
becomes N = q·2⁶ − c. Like the first attempt, these formats assume samples
near 16 LSB RMS a part (section Input scaling), and every figure below was
measured at that level unless another is named.

The default scenario meets its target with a ratio of 1.015 (section
Equal-error target), and the input scaling rows are in section Input
scaling. The bit-accurate model was also run on one job of each of the 18
shapes of the run-time range, the jobs behind the integer-bit table
(``python3 dv/model/wordlength.py --part range``).

============  ======  ==========  ========  ============================
K, L, M       max h   max g       rejected  saturated nodes
============  ======  ==========  ========  ============================
256,32,16     2.48    2,632       0
256,32,196    3.28    2,825       0
256,32,256    4.00    2,808       0
256,100,16    78.6    87,781      503       b, Σ⁻¹, q, e, γ̂
256,100,196   77.5    65,498      3
256,100,256   56.2    52,014      230       b, Σ⁻¹, q, e, γ̂
256,128,16    9.52    11,411      0
256,128,196   12.3    17,968      0
256,128,256   7.69    10,882      0
2048,32,16    3.63    42,028      0
2048,32,196   2.21    17,482      0
2048,32,256   2.46    17,818      0
2048,100,16   1.24    10,506      0
2048,100,196  0.89    6,899       0
2048,100,256  0.97    7,713       0
2048,128,16   1.29    12,250      0
2048,128,196  1.10    13,539      0
2048,128,256  1.10    12,767      0
============  ======  ==========  ========  ============================

Neither h nor g saturates on these jobs, and the largest values need 8 and
18 integer bits. The job that diverged in the first attempt (K = 256,
L = 100, M = 196, seed 1, from
``python3 dv/model/gen_job.py --build full --K 256 --L 100 --out DIR``) now
runs six sweeps with no rejection and no saturation, and it lists exactly
the 34 active users.

Two of the shapes above still diverge, and both have K = 256 and L = 100.
We ran the three shapes with that K and L with seeds 1, 3 and 2000, nine
jobs in all. The double model, on the rounded Σ_y, detects every user of all
nine without error. With the formats of the first attempt the bit-accurate
model saturated h and made wrong decisions on all nine. With those of the
second attempt it still diverges on four (seed 2000 with M = 16 and 256,
seed 3 with M = 16 and 256), with 102 to 503 rejected updates and 22 to 85
wrong decisions a job, and h saturates in one of them (seed 3, M = 16).

In each of the four the trajectory leaves that of the double model in sweep
2, while users that sweep 1 overestimated are removed one after another
with 1 + dc down to 10⁻³ and g in the hundreds to tens of thousands. No node
saturates and no update is rejected before that point, so the cause is
rounding, not range. With K/L near 2.5 the estimates of sweep 1 are poor,
and the correction of Σ⁻¹ is ill-conditioned when they are undone. Rounding
Σ⁻¹, b, h, g or q alone at its format in the double model gave no wrong
decision on three of these jobs (b alone gave 35 rejected updates on one),
so the effect comes from the nodes together, and the fraction bits of the
study, measured on the default scenario, do not cover these shapes. The
REJECTED and SATURATED flags are raised on all four jobs. This was an open
issue of the second attempt, and the next section resolves it. The figures of these two paragraphs come from
one-off runs of the bit-accurate and double models on those jobs, not from
a make target.

Corners of the run-time range
-----------------------------

The jobs above show that fraction bits measured on the default scenario do
not hold over the whole run-time range, so we reran the method at the six
corners of that range: K of 256 and 2,048 against L of 32, 100 and 128. Every
corner uses M = 196, the default activity (0.1) and SNR (10 dB mean, 3 dB
shadowing), the input level of 16 LSB and six sweeps, and runs the same
fixed-seed trials through the bit-accurate model and the double model.
``make wordlength-corners`` produces the scan and the last table of this
section, with 50 trials a corner (seeds 1000 to 1049). It took 19 minutes
with three processes on a shared machine. The slowest corner, K = 2,048 and
L = 128, took 15.5 s a trial for both models together, so all corners keep
the full trial count.

A wrong decision is a user that the bit-accurate model puts on the other side
of the decision threshold than the double model does. We use 0.9σ², the
threshold that the job generator writes into its descriptors. The target is
that of section Equal-error target at every corner. At K = 256 the double
model makes no error in any trial, so there the target allows no error
either. At K = 2,048 both models make errors, and users close to the
threshold fall to either side, so wrong decisions alone say little there.

With the formats of the second attempt, the bit-accurate model misses the
target at K = 256 with L = 100 and 128 (20 trials,
``python3 dv/model/wordlength.py --corners --trials 20 --format b=8.22
--format h=8.25 --format g=20.30``):

=====  ===  ======  ========  ============  =====  ======  =====  ==========  ========  ======================
K      L    trials  double    bit-accurate  ratio  target  wrong  jobs wrong  rejected  saturated nodes
=====  ===  ======  ========  ============  =====  ======  =====  ==========  ========  ======================
256    32   20      0         0             –      met     0      0           0
256    100  20      0         0.10981       –      missed  496    7           3,191     b, Σ⁻¹, q, e, γ̂
256    128  20      0         0.19521       –      missed  961    9           5,902     b, h, Σ⁻¹, q, e, γ̂, g
2048   32   20      0.27793   0.27663       0.995  met     449    20          0
2048   100  20      0.02107   0.02195       1.042  met     153    20          0
2048   128  20      0.00645   0.00578       0.897  met     45     17          0
=====  ===  ======  ========  ============  =====  ======  =====  ==========  ========  ======================

To find the node that starts the drift, the scan rounds one node at a time in
the double model and compares its decisions with those of the same model
unrounded. Both run on the rounded Σ_y, which the datapath sees and whose
format the requirements fix. A rejected update in the double model has
1 + dc ≤ 0, which only happens once Σ⁻¹ has left the inverse of the model
covariance. The scan covers every rounded node at its format and 2 and 4
bits below it, on the first 20 trials of the two K = 256 corners that
drifted. The rows below are those with a wrong decision or a rejection. The
other nodes (e, γ̂, 1/c² and 1/(1 + dc)) made none at any of their three
widths.

======  =========  ===========  ==================  ========
L       node       fraction     jobs with a wrong   rejected
                   bits         decision
======  =========  ===========  ==================  ========
100     Σ⁻¹        29           1                   951
100     b          22           1                   1,296
100     h          24           1                   575
128     Σ⁻¹        29           1                   2,343
128     b          22           2                   2,420
128     h          24           3                   2,437
128     h          26           0                   103
128     q (rows)   12           1                   0
128     g          26           0                   1
======  =========  ===========  ==================  ========

Σ⁻¹ keeps the 33 fraction bits that the requirements set. b at 22 bits, its
width in the second attempt, drifts on both corners on its own, and so does
h at 26 bits at L = 128, one bit more than its 25 bits of the second
attempt. The drift therefore starts from b, and at L = 128 from h as well.
It begins when a later sweep removes a user that sweep 1 overestimated. The user's b is then b₀/(1 + γ̂c₀), where
b₀ is the b it would have without its own estimate, and the correction
multiplies bbᴴ by g = γ̂(1 + γ̂c₀). With 1 + dc = 1/(1 + γ̂c₀) near 10⁻³, b is
a thousand times smaller than usual and keeps about 10 significant bits fewer,
while g is a thousand times larger. The rounding error of b therefore reaches
Σ⁻¹ amplified by the same factor, Σ⁻¹ no longer matches γ̂, and later users
see a wrong c and q. h = g·b is formed from the same small b and large g, so
it loses accuracy in the same step. At L = 128 it also needs more than S8,
because it reached 128, the clamp, in the first table.

The first attempt of this rerun widened b alone, to S6.26. The same 32 bits
hold b, because the largest b at the corners is 12.3 (K = 2,048, L = 100), and
the integer-bit table above asks for 5 integer bits. It met four corners but
still missed K = 256 with L = 128, where two jobs drifted with 107 wrong
decisions and 919 rejected updates, and h saturated (20 trials,
``python3 dv/model/wordlength.py --corners --trials 20 --format h=8.25
--format g=20.30``). The same run found g at 5.13·10⁵ at K = 2,048 and
L = 32, about 2% below the largest value of S20.30.

The second attempt of this rerun sets the formats below, which the datapath
chapter now lists.

=====  ===============  ================  =====================================
node   second attempt   corners           reason
=====  ===============  ================  =====================================
b      S8.22            S6.26             drift on removal, 5 integer bits
c      S16.22           S14.26            follows b, exact
h      S8.25            S10.28            drift on removal, h reached 128
g      S20.30           S22.30            5.13·10⁵ is 2% below the clamp
=====  ===============  ================  =====================================

c takes the fraction of b and 8 more integer bits than b, because it sums
2·128 parts of b, so it stays exact. h keeps two fraction bits above 26, the
width at which the scan still found rejections at L = 128. g has no natural
bound, because it grows as 1 + dc approaches zero, so we give it two integer
bits above the largest value seen. The rounding shifts follow from the
formats (datapath chapter, section One update, exactly).

With these formats every corner meets the target (``make
wordlength-corners``, 50 trials a corner):

=====  ===  ======  ========  ============  =====  ======  =====  ==========  =====  =====  ==========
K      L    trials  double    bit-accurate  ratio  target  wrong  jobs wrong  max b  max h  max g
=====  ===  ======  ========  ============  =====  ======  =====  ==========  =====  =====  ==========
256    32   50      0         0             –      met     0      0           1.78   9.05   4.68·10⁴
256    100  50      0         0             –      met     0      0           1.94   86.2   2.69·10⁵
256    128  50      0         0             –      met     0      0           2.50   85.3   4.88·10⁵
2048   32   50      0.26967   0.26899       0.998  met     892    50          11.2   11.0   4.88·10⁵
2048   100  50      0.01863   0.01902       1.021  met     248    49          12.3   2.50   3.84·10⁴
2048   128  50      0.00524   0.00534       1.018  met     65     34          11.3   2.09   3.72·10⁴
=====  ===  ======  ========  ============  =====  ======  =====  ==========  =====  =====  ==========

No update was rejected and no datapath node saturated in any of the 300
jobs. The scan above was run with these formats. In it b at 24 bits does not
drift, h at 26 bits still drifts at L = 128, and Σ⁻¹ needs the 33 fraction
bits of the requirements.

The default scenario was rerun with these formats (``make roc``, 100
trials). The bit-accurate model reaches an equal-error probability of
0.01791 against 0.01769 for the double model, a ratio of 1.013 (1.015 with
the second attempt), and 0.01791 is also the figure of the double model on
the rounded Σ_y. No job raised SATURATED or REJECTED. The input levels were
rerun with these formats as well (section Input level).

Input level
-----------

The formats of the corners rerun were again sized at 16 LSB, so we reran the
input scaling with them at 8, 16, 32 and 64 LSB RMS a part
(``make wordlength-input``). Each level runs the first 50 trials of
``make roc`` (seeds 1000 to 1049) through the bit-accurate model and
through the double model, both on the unrounded and on the rounded Σ_y. The
AGC only scales the received block, so the double model on the unrounded Σ_y
makes the same decisions at every level, and its figure is the reference of
the target. One trial takes about 13 s of processor time, and the run took
52 minutes with three processes on a heavily shared machine.

=======  ========  ===============  ============  =====  ======  =========  ========  ===============  ===========
AGC RMS  double    double, rounded  bit-accurate  ratio  target  SATURATED  REJECTED  clipped samples  clipped Σ_y
                   Σ_y                                           jobs       jobs      jobs             jobs
=======  ========  ===============  ============  =====  ======  =========  ========  ===============  ===========
8        0.01863   0.01959          0.01903       1.021  met     0          0         0                0
16       0.01863   0.01902          0.01902       1.021  met     0          0         0                0
32       0.01863   0.01858          0.01829       0.982  met     0          0         0                0
64       0.01863   0.01864          0.01850       0.993  met     0          0         46               0
=======  ========  ===============  ============  =====  ======  =========  ========  ===============  ===========

Every level meets the target, so the present formats hold from 8 to 64 LSB,
and the interface chapter states this range (section Input level). The
corners rerun added 4 fraction bits to b, as many as 64 LSB costs against
16 LSB, and with the formats of the second attempt the ratio there was 1.367
(10 trials, section Input scaling). Ratios below 1 at 32 and 64 LSB show the spread of
50 trials, not a gain. At 8 LSB the rounding of the samples costs the double
model 5% (0.01959 against 0.01863), and the bit-accurate model lies between
the two.

At 64 LSB the S9.0 samples clip in 46 of the 50 jobs, because their limit
of 256 is only four times the RMS. The bit-accurate model and the double
model on the rounded Σ_y start from the Σ_y of the clipped samples, so their
figures include the clipping, and in the sample
variant each of these jobs raises SATURATED. No Σ_y word was clipped at any
level, and no node of the datapath saturated. Levels below 8 LSB were not
run.

Several signatures per user
---------------------------

From release 1.2 a job can give each user S signatures, and an active user
sends the one that its data value picks (interface chapter, section Users
and signatures). The sweeps are those of S = 1, and only the list scan groups
the final γ̂ per user, so no format changes. What is new is the decision: a
user is listed with the data value of its largest γ̂. We therefore measure
joint activity and data detection against the double model, with the same
grouping applied to the γ̂ of both models.

=====================  ==================================================
parameter              value
=====================  ==================================================
signatures K           2048
signatures per user S  4, so 512 users
activity               each user active with probability 0.4
data                   two random bits a user, which pick its signature
chips, channel, SNR    as in the default scenario
L, M, sweeps, input    100, 196, 6 and 16 LSB RMS, as in the default
trials                 100, seeds 1000 to 1099
=====================  ==================================================

The activity keeps the default's load of about 205 sending users on 2048
signatures. At 10% of 512 users the load would be a quarter of that, and
the double model would make too few errors to judge a ratio (see the design
review, row D1).

A user's score is its largest γ̂ in units of σ², and its data value is the
index of that signature, the lowest on a tie. An active user counts as
missed when it is not listed or is listed with the wrong data value, and an
inactive user as a false alarm when it is listed. Because a wrong data value
does not depend on the threshold, such a user is missed at every threshold.
The equal-error point is found over the decision threshold as for activity
alone (section Scenario). The target is again at most 1.10 times the double
model, and the double model must make at least 100 errors over the trials
so that the ratio means something.

``make roc`` runs this figure after the activity figure of section
Equal-error target. It took 15 minutes for both figures with two processes
on a heavily shared machine (``make roc ROC_JOBS=2``). Without ROC_JOBS it
runs one process per core. The counts are pooled over the 100 trials, which
had 20,302 active users among 51,200, and are taken at each model's own
equal-error threshold.

==========================  ===========  =========  ======  ==========  ===========  ======  ============
model                       equal-error  threshold  missed  wrong data  false alarm  errors  listed with
                            probability  (σ²)                                                count ≥ 2
==========================  ===========  =========  ======  ==========  ===========  ======  ============
bit-accurate                0.02810      1.271      551     27          851          1,429   437
double                      0.02813      1.271      552     27          852          1,431   431
double, on the rounded Σ_y  0.02815      1.273      552     27          853          1,432   433
==========================  ===========  =========  ======  ==========  ===========  ======  ============

The ratio is 0.999 and the double model makes 1,431 errors, so the target
is met. No job raised SATURATED or REJECTED, and no sample or Σ_y word was
clipped. Wrong data values are rare (27 of 20,302 active users), and the
joint figure is set by activity, at a threshold near 1.27σ² rather than the
0.9σ² of the default scenario. About four listed users a job have two or
more signatures above the threshold. These are the uncertain data decisions
of the interface chapter, and at most 27 of the 437 carry a wrong data
value.

Cell-free combining
-------------------

A cell-free job combines the covariances of several APs with the step of
the datapath chapter (section Cell-free combining). That step is not the
exact coordinate minimum, and it adds nodes with formats of their own (N,
H, 1/H, β, ω and the g_b path). We therefore measure three detection
figures on a cell-free scenario and rerun the one-node method on the new
nodes.

=====================  ==================================================
parameter              value
=====================  ==================================================
signatures K           2048, one a user
signature length L     100
APs                    4, with M_b = 49 each, at the centres of the four
                       quadrants of a unit square
users                  placed uniformly in the square, each active with
                       probability 0.1
path loss              distance to the power −3.7
β                      ratio of each AP's gain to the user's strongest,
                       kept for the two strongest APs and rounded to U1.15,
                       zero for the other two
ω                      M_b / max M, so 1.0 at every AP
user SNR               log-normal, 10 dB mean and 3 dB standard deviation,
                       at the user's strongest AP
input                  one block AGC over all four APs to 16 LSB RMS a
                       part, so the APs share σ²
sweeps                 6
seeds                  5000 onwards, one a trial
=====================  ==================================================

The bit-accurate model runs on the rounded Σ_y of each AP with the β and
ω words. The double model takes the same step on the Σ̂_b of the unrounded
samples, with the same β and ω. The three figures are pooled over the
trials, with the equal-error point of section Scenario, and the counts are
taken at each model's own equal-error threshold:

(a) The bit-accurate model against the double model. The target is at
    most 1.10, and the double model must make at least 100 errors.
    ``roc.py`` flags a run with fewer, and its ``--cellfree-activity``
    option then raises the activity, which the output states.
(b) The step against the exact coordinate minimum, both in double
    precision. The exact minimum is a root of the derivative of the cost
    along γ_k. The real roots of the polynomial of degree 2C − 1 split the
    interval between the smallest and the largest per-AP minimum into pieces
    of one sign, and every change of the derivative from negative to
    positive is refined by bisection to the last bit of a double. When
    there are several, the one of lowest cost is taken. The target is again
    at most 1.10.
(c) For information, each user detected from its strongest AP alone (β of
    1.0 there and zero elsewhere), in double precision on the same samples.

``make roc`` runs these figures after the joint figure, over 100 trials.
On a heavily shared machine one trial took about 11 minutes in one process
for the four models together, so the 100 trials were not run. The
figures below come from the first 24 trials (seeds 5000 to 5023, 4,974
active users among 49,152), the trials that three processes finished in 90
minutes (``python3 dv/model/roc.py --figure cellfree -j 3 --stop-after
90``). The script estimates about 375 minutes for all 100 at that load.

===========================  ===========  =========  ======  ===========  ======
model                        equal-error  threshold  missed  false alarm  errors
                             probability  (σ²)
===========================  ===========  =========  ======  ===========  ======
bit-accurate                 0.00177      1.150      9       78           87
double, step                 0.00174      1.146      9       77           86
double, exact minimum        0.00174      1.139      9       77           86
double, strongest AP alone   0.01304      1.974      66      575          641
===========================  ===========  =========  ======  ===========  ======

The ratios are 1.015 for (a) and 1.000 for (b), both within 1.10, and 7.50
for (c). No job raised SATURATED or REJECTED, no update of either double
model was rejected, and no sample or Σ_y word was clipped. The figures do
not meet the requirement, however, because the double model made only 86
errors in 24 trials, fewer than the 100 needed to judge a ratio, and the
script reports the run as missed. At the rate of these trials, about 4 errors
a trial, the 100 trials at the default activity would give well over 100,
so the activity was not raised. The step and the exact minimum made the
same errors, and combining the two strongest APs cuts the equal-error
probability of the strongest AP alone by a factor of 7.5.

Word lengths of the step
~~~~~~~~~~~~~~~~~~~~~~~~

The scan rounds one node at a time in the double model with the step, as
in section Fraction bits. Its reference keeps the path-loss ratios as β,
unrounded, and ω exact, so that the β row measures the U1.15 word itself.
The nodes are rounded where the datapath rounds them:

* N, each AP's term ω_b β_b (q_b − c_b), to the 26 fraction bits of c,
* H, each AP's ω_b β_b² c_b, which the datapath rounds to 26 fraction bits
  before it multiplies by c_b exactly,
* 1/H, to a mantissa of 32 bits,
* β and ω, to the 15 fraction bits of U1.15,
* dβ_b, to the 22 fraction bits of d,
* 1/(1 + dβ_b c_b), to a mantissa of 32 bits, and
* g_b, to its 30 fraction bits.

Each node is tried 8 and 16 bits below its width. When it exceeds the
limit, the scan bisects between the last width within it and the first
width over it, which assumes that fewer bits never help. A node still
within the limit 16 bits down is listed as at most that width. The limit is
a ratio of 1.02, the mark of section Fraction bits. ``make
wordlength-cellfree`` produces the table from the first 4 trials of the
cell-free figures (seeds 5000 to 5003).

The double model with the step made 2 misses and 17 false alarms on these
trials (equal-error probability 0.00224), so one more error moves the ratio
by about 5%, and a width within 1.02 made no more errors at the equal-error
point. The last column counts the users that the rounded model puts on the
other side of the reference's threshold at the smallest width. The run took
59 minutes with two processes on a heavily shared machine.

=========================  ==========  ===========  ======  =========
node                       width used  smallest     margin  decisions
                                       within 1.02          changed
=========================  ==========  ===========  ======  =========
N (ω_b β_b (q_b − c_b))    26          at most 10   ≥ 16    1
H (ω_b β_b² c_b)           26          at most 10   ≥ 16    0
1/H                        32          at most 16   ≥ 16    0
β                          15          at most 7    ≥ 8     2
ω                          15          not run      –       –
dβ_b                       22          at most 6    ≥ 16    0
1/(1 + dβ_b c_b)           32          at most 16   ≥ 16    6
g_b                        30          20           10      13
=========================  ==========  ===========  ======  =========

Widths are fraction bits, and mantissa bits for the two reciprocals. Every
node of the step has at least 8 bits to spare except g_b, which keeps 10.
g_b at 19 bits reached a ratio of 2.49 (48 decisions changed), at 18 bits
4.14, and at 14 bits the rounded corrections drove Σ⁻¹ so far off that
47,629 updates were rejected. As in section Fraction bits, g is the node
with the least to spare, and the cell-free path keeps its 30 bits.

Three rows need care. ω is 1.0 at every AP of this scenario, because all
four APs have 49 antennas, so no rounding changes it and the row was not
measured. A scenario with unequal M_b is needed for it. 1/(1 + dβ_b c_b) at
16 bits gave a ratio of 0.789 with 6 changed decisions, so the rounding
already acts there, and the lower ratio is the chance of 4 trials, not a
gain. Finally, 4 trials are few. With more of them a narrow width has more
chances to cost an error, so the smallest widths above are optimistic and
are no design values. The formats of the datapath chapter are unchanged.

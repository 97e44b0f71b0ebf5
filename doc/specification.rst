Lempa-BPOSD specification
=========================

The block decodes one CSS sector of a quantum LDPC code. A syndrome frame
arrives with a job ID and a 64-bit capture time, the block runs normalized
min-sum belief propagation (BP) on it, and when BP does not converge it sorts
the posteriors, eliminates over GF(2) and sweeps a list of candidates, either
the order-2 combination candidates (OSD-CS) or an exhaustive search of order
w. A bank can also take soft syndromes, one readout byte per check, and then
decodes measurement errors jointly with data errors. A bank can run BP in
layers instead of flooding, and can keep a best OSD-CS candidate for each
independent cluster of the problem and release their combination. A window
bank decodes a circuit-level problem window by window, and the block corrects
each window's syndrome by what the windows before it committed. The
correction leaves in the cycle in which the time base equals the capture time
plus the programmed latency D. This document fixes the
algorithm bit for bit and the cycle of every phase. Ports, registers and table
formats are in the interface document.

Build parameters
----------------

======== ====== ======= ===== ==========================================
name     full   layout  small meaning
======== ====== ======= ===== ==========================================
N_MAX    4096   128     128   variable columns
M_MAX    256    64      32    checks
N_OSD    512    128     64    OSD columns, the width of the elimination
L_MAX    96     12      24    schedule slots, 6 N_MAX / M_MAX
======== ====== ======= ===== ==========================================

A code loaded into a bank has N columns and M checks with 1 <= N <= N_MAX and
1 <= M <= M_MAX. Row weight is at most L_MAX and column weight at most 6.
We write ``N' = min(N, N_OSD)`` for the number of OSD columns. Every
formula below uses the bound bank's N, M, schedule length L (1 to L_MAX),
iteration limit I (1 to 32), scaling alpha (0 to 16, in sixteenths),
lambda (0 to 16), the fields ERASE, ERASE_LLR and ASCHED of its second
parameter word (see Erasure map and Scaling schedule), the fields SOFT,
OSD_E, ORDER (0 to 4), LAYERS, CLUSTER and WINDOW of its third (see Soft
syndromes, Exhaustive sweep, Layered schedule, Cluster-local OSD and Window
banks), the layer boundaries B_1 to B_7 of its fourth, and the commit columns
NC and shift rows SH of its fifth.

Numbers
-------

* A prior LLR ``p[j]`` is 8-bit signed (-128 to 127). A positive LLR favours no
  error on column j.
* A message is 7-bit, saturated symmetrically to -63..63. ``sat(x)`` clamps x to
  that range.
* A posterior ``P[j]`` is exact in 10-bit signed arithmetic (the largest
  magnitude is 128 + 6 x 63 = 506).
* The effective prior ``ep[j]`` of a job is the bound bank's ERASE_LLR where
  the bank has ERASE set and the job's erasure map marks column j, and
  ``p[j]`` elsewhere. Every rule below that takes a prior takes ``ep``.
* The hard decision of a posterior or prior x is 1 when x < 0.
* Rows at or above M and columns at or above N are ignored wherever a table or
  syndrome carries them, and correction bits at or above N are 0.

Erasure map
-----------

A job on a bank with ERASE set carries an erasure map, one bit per column,
in the erasure beats of its frame. A marked column is erased, so its
effective prior is ERASE_LLR whatever the bank's prior is. With the usual
ERASE_LLR of 0 an erased column has no preferred value, and OSD finds
corrections inside the erased set. Map bits of columns at or above N are
ignored, and a job on a bank with ERASE clear has an empty map.

The effective prior replaces the bank prior in every use:

* BP's initial posteriors and every posterior sum of a variable pass.
* The hard decision of ep, which is the result of a job cut off before its
  first variable pass ends, of a job stopped by a schedule error at
  iteration 0, of convergence at check pass 0, and of a window job cut off
  before its BP starts (see Window banks). Any other job is never cut off
  before its BP starts, because the BP engine is free from the cutoff of the
  job that holds it plus one, and the collision rule puts the next cutoff
  later.
* The soft weights of OSD, and so the OSD-0 cost and every candidate cost.

The sort, the elimination, the candidate order, the H.e check, the fallback
order, the header and the phase formulas are unchanged. A map of all zeros
decodes as the same syndrome on a bank with ERASE clear. The map is kept in
flops with the syndrome and, like the priors, has no protection.

Belief propagation
------------------

Let ``C(j)`` be the checks of column j and ``V(i)`` the columns of check i. Each
check keeps a compressed state built in a check pass: ``min1``, ``min2``,
``idx`` (the edge holding min1) and ``sgn`` (the product sign including the
syndrome bit), plus the sign of each incoming message.

One BP run goes as follows, with ``m[i][j] = 0`` for every edge before the
first pass and ``P[j] = ep[j]``.

For k = 0, 1, ..., I:

1. Check pass k. For every edge, ``q[i][j] = sat(P[j] - m[i][j])``. For every
   check i, ``sgn[i] = s[i] xor (xor of (q[i][j] < 0) over V(i))``; ``min1`` is
   the least ``|q|`` over V(i), ``idx`` is the edge with the lowest schedule
   slot among those holding min1, and ``min2`` is the least ``|q|`` over the
   other edges. ``min1`` and ``min2`` start at 63, so a check with one edge has
   min2 = 63 and a check with no edge has min1 = min2 = 63. In the same pass
   each check computes the parity of the hard decisions of ``P`` over V(i).
2. Convergence. If every check's parity, XOR its flip ``f_k[i]``, equals its
   syndrome bit, BP has converged after k iterations, and the result is the
   hard decision of P (for k = 0, the hard decision of ep) with the flips
   ``f_k``. A hard job has ``f_k = 0`` for every k (see Soft syndromes).
3. If k = I, BP ends unconverged with posteriors P.
4. Variable pass k. Every check sends
   ``m[i][j] = (-1)^(sgn[i] xor (q[i][j] < 0)) x sc_k(mag)``
   with ``mag = min2`` on edge idx and ``min1`` on the others. Every column
   sums ``P[j] = ep[j] + sum of m[i][j] over C(j)``. The hard decision of the
   new P is the result of iteration k + 1.

The scaling of variable pass k is ``alpha_k``, entry k of the bank's ALPHA
table when the bank has ASCHED set, and the PARAM field alpha for every k
otherwise. The scaled magnitude is

``sc_k(mag) = floor((alpha_k x mag + r) / 16)``

with ``r = 0`` on a bank with N <= N_OSD and ``r = 8`` on a bank with
N > N_OSD. A bank of N_OSD columns or fewer so takes the floor, as in release
1.4, and a wider bank rounds to nearest with halves rounded up. Both give 0 to
63, so the message stays within 7 bits. We round on wide banks because the
floor, which lowers nearly every message by a fraction of a step, damps BP on
their long rows and raised the logical failures of the 4,096-column code well
above those of the double-precision model (make lfr-large).

Check pass k + 1 subtracts exactly the message that variable pass k added, so
a message rebuilt from the check state of pass k is always scaled by alpha_k
with the bank's r. The header's iteration count after variable pass k is
k + 1, and is not the index of the scaling.

A message of magnitude 0 carries no sign. The sign of ``q = 0`` is positive.
Ties for min1 give min2 = min1, so the choice of idx among tied edges changes no
message. The result does not depend on the order of edges within the schedule.

The syndrome ``s`` is the frame's syndrome, rows 0 to M - 1.

Soft syndromes
--------------

A bank with SOFT set takes one signed byte ``v[i]`` per check instead of a
syndrome bit. Its syndrome bit is the sign, ``s[i] = 1`` when ``v[i] < 0``, and
its reliability is ``mu[i] = min(|v[i]|, 63)`` with ``|-128|`` taken as 128. A
job keeps only s and mu. Each check's measurement is treated as one more
variable node of degree one, the syndrome node of check i, joined only to
check i and with prior ``mu[i]``.

* In every check pass of a soft job, check i starts its state with
  ``min1 = mu[i]``, ``idx`` the syndrome node and ``min2 = 63``, instead of
  ``min1 = min2 = 63``. The syndrome node adds no sign, because mu is never
  negative, and it comes before every edge in the tie rule for idx. The
  messages to the data columns then follow the rules above exactly. A check
  with ``mu = 0`` sends only zero messages, and one with ``mu = 63`` behaves as
  a hard check.
* At the end of check pass k the message to the syndrome node is
  ``m_s[i] = (-1)^sgn[i] x sc_k(mag)``, with ``mag = min2``
  when idx is the syndrome node and ``min1`` otherwise, and its posterior is
  ``F[i] = mu[i] + m_s[i]``. The flip of check i for iteration k + 1 is
  ``f_(k+1)[i] = 1`` when ``F[i] < 0``. Iteration 0 has ``f_0 = 0``.
* Check pass k decides convergence with ``f_k``, so the flips pair with the
  data hard decision of the same iteration. Variable pass k gives the data
  result of iteration k + 1, and check pass k gives its flips. Check pass I
  gives no flips.
* ``alpha_k`` is the scaling of variable pass k, so with ASCHED set a flip of
  iteration k + 1 uses entry k of the ALPHA table. Check pass I uses none.

A hard job is a job on a bank with SOFT clear. It has ``mu[i] = 63`` and
``f_k = 0`` for every check and iteration, and decodes bit-exactly as in
release 1.2. The flips of checks at or above M are 0. mu, s and f are kept in
flops like the syndrome and have no protection.

The corrected syndrome of a job is ``s' = s xor f``, with f the flips that
go with its result.

Layered schedule
----------------

A bank with LAYERS above 0 runs BP on ``G_L = LAYERS + 1`` layers of checks,
one layer per pass, so that each layer sees the posteriors that the layers
before it have just updated. Layer g holds the checks i with
``B_g <= i < B_(g+1)``, where ``B_0 = 0``, B_1 to B_7 are the boundaries of
the bank's fourth parameter word and ``B_(G_L)`` is taken as 512. The last layer
G_L - 1 therefore holds every check from B_(G_L - 1) up, and boundaries above
B_(G_L - 1) are not used. A layer may be empty, and every layer from a boundary
at or above M on is empty. With the fourth word at its reset value every
check is in layer G_L - 1, so the passes of the other layers change no state.
This is defined behaviour, and software writes the boundaries first. With
LAYERS = 0 the bank floods, exactly as in the sections above.

Pass k (k = 0, 1, ...) is check pass k and variable pass k, and it processes
layer ``a(k) = k mod G_L``. The iteration limit I, the header's iteration
field, the index of ALPHA and every timing formula count passes, so a bank
with I = 32 and G_L = 4 sweeps its layers eight times in the cycles of 32
flooding iterations. The run differs from flooding as follows, and every
other rule of Belief propagation and Soft syndromes holds as written:

* Every check keeps its messages ``m[i][j]`` and, on a soft bank, its flip
  ``f[i]`` from the pass that last built its state. Both are 0 at the start
  of the job, so a check whose layer has not run yet sends 0.
* In check pass k every check forms the parity of the hard decisions of P,
  and convergence at C_k is decided as in flooding with the flips as they
  stand, ``f_k[i]``.
* Only the checks of layer a(k) build a new state in check pass k, from
  ``q[i][j] = sat(P[j] - m[i][j])`` with their current messages. A soft
  check of that layer also takes its new flip with alpha_k, so
  ``f_(k+1)[i]`` is the new flip for a check of layer a(k) and ``f_k[i]``
  for every other check.
* In variable pass k the checks of layer a(k) send the messages of their new
  state, scaled by alpha_k. Every other check sends its current messages
  again. Every column sums ``P[j] = ep[j] + sum of m[i][j] over C(j)`` with
  the messages so sent, so P is the prior plus the latest message of each of
  its checks.
* Check pass I decides convergence only, as in flooding.

The hard decision after variable pass k is the result of iteration k + 1,
and OSD takes ``s' = s xor f_I`` with the flips as they stand after check
pass I - 1. The sort, OSD and the correction follow from the posteriors after
the last pass, as in flooding. Whether two checks of one layer share a column
is not checked, because the checks of a layer are updated together as in
flooding and any partition decodes as given here. A code whose layers are
not contiguous ranges is loaded with its checks reordered, and the syndrome
bits follow that order.

Reliability sort
----------------

After BP ends unconverged, every column j < N gets a bin
``b[j] = clamp(floor(P[j] / 4), -32, 31) + 32`` (0 to 63, floor rounds toward
minus infinity). The sorted order ``perm[0..N-1]`` lists the columns by
ascending bin, and columns with equal bins by ascending index. The least
reliable columns come first because a negative posterior favours an error.

OSD runs on the first N' sorted columns, ``perm[0] .. perm[N'-1]``, the OSD
columns. On a bank with N <= N_OSD every column is an OSD column. The other
columns are zero in OSD-0 and in every candidate, so they never enter a
correction sent with an OSD status. Restricting OSD to the least reliable
columns is a common variant of BP+OSD for large matrices, and its cost in
logical failures is reported by the logical-failure runs.

Elimination and OSD-0
---------------------

OSD takes the corrected syndrome ``s' = s xor f_I``, with ``f_I`` the flips of
iteration I, whose posteriors it sorts. Everything in this section and the
next takes s' where it says s, including the inconsistent case, and the flips
of an OSD result are ``f_I``. For a hard job s' = s.

Let ``h[c]`` be column c of H (rows 0 to M - 1). Going through ``k = 0 .. N'-1``,
sorted column ``perm[k]`` is a pivot column when ``h[perm[k]]`` is not in the
span of the pivot columns chosen before it. The pivot set is therefore unique,
and the rank r is its size. We call the other OSD columns non-pivot columns and
number them in sorted order ``u[0] .. u[K-1]`` with ``K = N' - r``. Every rule
of this section and of the sweeps reads the OSD columns where it speaks of
the columns of H.

* The syndrome is inconsistent when s is not in the span of the OSD columns.
  With N > N_OSD this includes a syndrome that lies in the span of H but not
  in that of the OSD columns.
  The job then ends OSD with status OSD inconsistent, and the BP hard decision
  is sent.
* Otherwise the OSD-0 solution ``e0`` is the unique vector that is zero on the
  non-pivot columns and outside the OSD columns and satisfies ``H e0 = s``.
* Every non-pivot column has a unique expansion
  ``h[u] = sum of h[c] over a set A(u) of pivot columns``.

The choice of pivot row inside the hardware changes none of these results.

Candidate sweep
---------------

A bank sweeps with OSD-CS when OSD_E is clear and with the exhaustive sweep
of order ``w = ORDER`` when OSD_E is set. Both start from OSD-0 and take
``lambda' = min(lambda, K)``. A candidate with flip set F (a set of non-pivot
columns) has the error vector ``e0 xor (sum over F of (e_u + sum of e_c over
A(u)))``, where ``e_c`` is the unit vector of column c, which again satisfies
``H e = s``. Its cost is the sum of ``ep[j]`` over its set bits, so a negative
prior lowers the cost, and with ERASE_LLR = 0 an erased column costs nothing.
The winner has the lowest cost, and among equal costs the earliest candidate.

The sweep scores eight candidates per cycle in groups. OSD-0 is the best
candidate before the first group. After each group the best candidate becomes
the lowest-cost candidate of the group (earliest on a tie) if its cost is
strictly below the current best. The number of candidates scored after group
x is 1 plus the non-empty entries of groups 0 to x. After the last group the
best candidate is the winner. The group order below matters to the result of
a cut-off sweep. The inconsistent case has no sweep.

OSD-CS
~~~~~~

The candidates, in their fixed order, are:

1. Candidate 0, OSD-0 itself.
2. For a = 0 .. K-1, candidate 1 + a flips ``u[a]``.
3. For every pair a < b < lambda' in lexicographic order, the next candidate
   flips ``u[a]`` and ``u[b]``.

The candidate count is ``C = 1 + K + lambda' (lambda' - 1) / 2``. The
groups are:

* Weight-1 groups ``x = 0 .. ceil(K/8) - 1`` hold ``u[8x] .. u[8x+7]`` (slots
  past K are empty).
* Then 15 weight-2 groups ``y = 0 .. 14`` hold entries ``8y .. 8y+7`` of the
  fixed list of the 120 pairs a < b < 16 in lexicographic order. An entry with
  ``b >= lambda'`` is empty. Note that the weight-2 groups are always 15, for
  every lambda.

``G = ceil(K/8) + 15`` groups in all.

Exhaustive sweep
~~~~~~~~~~~~~~~~

The candidates are OSD-0 and then every set of 1 to w columns among
``u[0] .. u[lambda'-1]``, by weight and, within a weight, in colexicographic
order. Let ``L_k`` be the list of the ``C(16, k)`` sets of k indices from 0 to
15 in colexicographic order: set ``{a_1 < .. < a_k}`` comes before
``{b_1 < .. < b_k}`` when, at the highest position where they differ,
``a_j < b_j``. Entry t of ``L_k`` is the set whose rank in that order is t,
so ``L_2`` starts {0,1}, {0,2}, {1,2}, {0,3}. The sets inside the first
lambda' indices are exactly the first ``n_k = C(lambda', k)`` entries of
``L_k``. The candidate count is ``1 + n_1 + .. + n_w``, at most 2,517 (lambda'
16, w 4).

* For k = 1 to w in turn, ``g_k = ceil(n_k / 8)`` groups of weight k. Group y
  of weight k holds entries ``8y .. 8y+7`` of ``L_k``, and an entry at or above
  ``n_k`` is empty. Entry ``{a_1, .., a_k}`` flips ``u[a_1] .. u[a_k]``.
* ``G = g_1 + .. + g_w`` groups in all, at most 315 (2 + 15 + 70 + 228).

An empty sweep has G = 0, which happens with ORDER 0 or lambda' = 0. It has no
groups, and the best candidate OSD-0 is the winner (see OSD timing).

Cluster-local OSD
-----------------

A bank with CLUSTER set sweeps the OSD-CS candidates and, beside the best
candidate of the sections above (the OSD-CS best), keeps a best candidate
for each cluster of the region defined below. The region splits into
clusters that touch disjoint checks, so the flips chosen in one cluster do
not change the cost of another, and their combination can fix errors in
several clusters at once. CLUSTER is never set together with OSD_E. The
candidate list, the groups, the statuses and scored are those of OSD-CS, the
merges come two cycles later (see OSD timing), and a job that does not reach the sweep decodes as on a
bank with CLUSTER clear.

Region
~~~~~~

The region size k* is the smallest k <= N' for which s' lies in the span of the
sorted columns ``h[perm[0]] .. h[perm[k-1]]``, with ``k* = 0`` when s' = 0.
The region is the sorted columns ``perm[0] .. perm[k*-1]``, and when
k* > 0 column perm[k* - 1] is a pivot. An inconsistent syndrome has no
region and no sweep. The region non-pivots are ``u[0] .. u[K*-1]``, the
non-pivot columns inside the region, so K* <= K.

Clusters
~~~~~~~~

The region's columns are labelled in sorted order, k = 0 .. k* - 1. A
cluster has an id from 0 to 7 and a check set, and is live from the column
that opens it until it is merged into another. An id is free when no live
cluster has it. For column ``c = perm[k]``, with T the set of ids of the live
clusters whose check set shares a check with C(c):

* T is empty and an id is free: c opens a new cluster with the smallest free
  id and the check set C(c).
* T is empty and all eight ids are live: c joins cluster 7, the live cluster
  with the largest id.
* T is not empty: c joins cluster ``t = min T``. Every other cluster of T is
  merged into t, with its columns and checks, and its id is free from column
  k + 1 on.

In each case the checks C(c) join the check set of the cluster that c joins.
The cluster of a region column is the cluster that holds it after column
k* - 1. Columns after the region take no part, even where they share checks
with two clusters. While fewer than eight clusters are live the clusters are
the connected components of the region, two columns being joined when they
share a check. A component that finds every id live joins cluster 7, which
only gives up the separate choice of its flips.

Cluster bests
~~~~~~~~~~~~~

A candidate counts for cluster t when every column that it flips is a region
non-pivot of cluster t. OSD-0 counts for no cluster, and neither does a
weight-2 candidate with a column outside the region or with its two columns
in different clusters.

Each cluster keeps a best candidate and its cost change d_t, its cost minus
the OSD-0 cost. Before the first group every cluster's best is OSD-0 with
d_t = 0. At each merge, each cluster takes the lowest-cost candidate of the
group that counts for it, the earliest on a tie, when its cost change is
strictly below d_t. A cluster's best is therefore the earliest candidate of
lowest cost among those it counts, when that cost is below the OSD-0 cost.

The combination applies the flips of every cluster's best to OSD-0. With F
the union of the flipped columns of the cluster bests, its error vector is
``e0 xor (sum over F of (e_u + sum of e_c over A(u)))``, which satisfies
``H e = s'``. Every column of A(u) lies in the cluster of u, so the terms of
different clusters do not overlap, and the cost of the combination is the
OSD-0 cost plus the sum of d_t. It has at most 16 flipped columns.

Result
~~~~~~

After every merge the result is the combination when its cost is strictly
below the cost of the OSD-CS best, and the OSD-CS best otherwise. A cut-off
sweep releases the result after the last merge before its cutoff, and a
complete sweep the result after its last merge. The cost released is never
above the cost that OSD-CS would release, and a flip outside the region,
which no cluster takes, stays available through the OSD-CS best.

Correction
----------

The correction vector has one bit per column in original column order:

* BP converged: the hard decision at convergence.
* OSD statuses: the best candidate's error vector when the job is released,
  and on a bank with CLUSTER set the result of Cluster-local OSD.
* BP hard decision and OSD inconsistent: the hard decision of the last
  completed iteration, or of ep if no variable pass completed.

The flips sent with a soft job's correction are those of the same result:
``f_k`` for BP converged at check pass k, ``f_I`` for the OSD statuses and
OSD inconsistent, and for BP hard decision the flips of the last completed
iteration (``f_(k+1)`` after variable pass k), or 0 if no variable pass
completed.

Status codes
------------

==== =================== ===================================================
code name                released with
==== =================== ===================================================
0    BP converged        the hard decision satisfied the syndrome
1    sweep complete      every group of the sweep was merged, or the sweep
                         was empty
2    sweep partial       at least one group, not all, was merged
3    OSD-0               OSD-0 was ready, no group merged
4    BP hard decision    OSD-0 not ready
5    OSD inconsistent    s' is not in the span of the OSD columns
==== =================== ===================================================

The correction header also carries iterations, rank and candidates scored, and
a memory flag that is set when an uncorrectable RAM error stopped part of the
job's work (see Memory protection):

* iterations: k for BP converged, the number of completed variable passes for
  BP hard decision, and I for statuses 1, 2, 3 and 5.
* rank: r for statuses 1, 2, 3 and 5, else 0.
* scored: 1 for OSD-0 and for an empty sweep, 1 plus the non-empty entries
  merged for statuses 1 and 2, else 0. It is at most 2,517.

Time and jobs
-------------

Every cycle count below is in cycles of the one clock, and every time is a time
base value. The time base advances by one per cycle, so a time names a cycle.
An event "at t" takes effect at the end of cycle t and is visible from t + 1.

Expected time
~~~~~~~~~~~~~

The block decides every timed event one cycle ahead, so that no port-to-port
path runs through the time base. The expected time of a cycle is the time base
of the cycle before it plus one. A cycle has no expected time when the cycle
before it is a discontinuity (see Flush and time-base discontinuity) or in
reset. The timed events are the cutoff, the release, the active-bank change
and the switch retirement, and each happens in the cycle whose expected time
equals its time. While the time base advances by one per cycle the expected
time equals the time base, so every time below also names the cycle in which
the time base has that value.

Admission
~~~~~~~~~

A frame is a header beat followed by SB syndrome beats and, when the bound
bank has ERASE set, ``EB = ceil(N/64)`` erasure beats (EB = 0 otherwise).
``SB = ceil(M/64)`` for a hard bank and ``SB = ceil(M/8)`` for a bank with
SOFT set. The bank of the frame is bound from its capture time T_c at the
header beat (see Bank switch), so its length is known before the first
syndrome beat. The header beat also carries the frame's kind, two bits that
say whether it is soft and whether it carries a map, and the START bit of a
window frame. The kind of a frame matches its bank when the soft bit equals
the bank's SOFT, the map bit equals its ERASE, and START is clear or the bank
has WINDOW set. Its decision beat is the first beat that carries TLAST or, for
a frame bound to a valid bank while enabled, the expected last beat (beat
``SB + EB`` after the header), whichever comes first. Let T_L be the time of the decision beat. Beats
after the decision beat up to and including the next TLAST belong to the same
frame and are dropped silently.

With ``R = T_c + D`` (D, ENABLE and the bound bank's valid bit sampled at the
decision beat), the admission checks run
in this order, and the first that fails rejects the frame with its reason:

==== ============= ===========================================================
code reason        fails when
==== ============= ===========================================================
1    disabled      the block is disabled
2    bank invalid  the bound bank is not valid
3    framing       TLAST is on the header or on a beat before the expected
                   last beat, or is missing from the expected last beat, or
                   the frame's kind does not match its bound bank
4    future        T_c > T_L
5    busy          both slots are busy in the admission cycle
6    late          R < T_L + 16, or a completed bank switch has a boundary B
                   and T_c < B, or the cycle after the decision beat is a
                   discontinuity
7    collision     ``R < T_L + n``, where n is the number of cycles from the
                   decision beat to the collision reference (see below)
14   chain         the bound bank has WINDOW set, START is clear, and the
                   chain is broken in the admission cycle (see Window banks)
==== ============= ===========================================================

The admission cycle is the second cycle after the decision beat, ``A = T_L + 2``. A rejection writes an error record
(reason, job ID, T_L) and sends nothing on the correction port. An admitted job
takes the lower-numbered free slot and holds it from A + 1. The ingress never
stalls the stream except around reset.

The collision reference is a cycle, the first in which the header of a new
packet can leave without cutting into the packet before it or into that
packet's gather. An admitted job sets it to ``R + 1 + PB_ref - T_L`` cycles
after its decision beat, with ``PB_ref = ceil(N/64) + FB``, which is the cycle
whose expected time is R + 1 + PB_ref while the time base advances by one. A
window job sends
fewer data beats, but the egress gathers all ceil(N/64) words of its
correction (see Window banks), so PB_ref counts them all. While the time base
advances by one, the rule is therefore ``R < R_prev + 1 + PB_ref,prev`` with
the values of the previous admitted job. A flush sets the reference from the
packet that it spares (see Flush and time-base discontinuity), and because the
reference is a cycle it keeps its place across a discontinuity. Reset clears
it, and a cleared reference rejects no frame. A frame is compared with the
reference as it stands in the cycle after its decision beat, after a flush in
that cycle.

Engine grants
~~~~~~~~~~~~~

There is one BP engine and one OSD engine, each granted in admission order.
With F_bp the first cycle in which the BP engine is free, the job's BP starts
at ``S = max(A + 1, F_bp)``, and a window job's at
``S = max(A + 1, F_bp, T_K + 1)``, with T_K the cycle in which it takes the
carry (see Window banks). A job admitted after a window job that waits for
the carry waits behind it. A window job cut off before its BP starts gives
up its turn, so the job behind it can start from c + 1, with c that job's
cutoff.

BP timing
~~~~~~~~~

With ``T_CP = L + 8`` and ``T_IT = 2L + 16``:

* Check pass k ends at ``C_k = S + k T_IT + T_CP - 1``. Convergence at C_k
  gives status BP converged with k iterations, and the BP engine is free from
  C_k + 1.
* Variable pass k (k < I) ends at ``V_k = S + (k+1) T_IT - 1``. At V_k the
  slot record takes the new hard decision and the iteration count k + 1.
* If check pass I does not converge, BP is done at C_I and holds the engine
  until the handover.

The handover to OSD is at ``H = max(C_I + 1, F_osd)``, with F_osd the first
cycle in which the OSD engine is free. The BP engine is free from H + 1.

OSD timing
~~~~~~~~~~

OSD-0 is ready at ``E0 = H + S / 4 + N_OSD + N' + 40`` with
``S = max(N, N_OSD)`` rounded up to a multiple of 8 (sort S / 4 + 16, two
passes of eight columns a cycle, load N_OSD + 5, elimination N' + 4, OSD-0
16). For N <= N_OSD this is ``H + 5 N_OSD / 4 + N + 40``. At E0 the record
takes status OSD-0 with the rank, or OSD inconsistent. In the inconsistent
case the OSD engine is free from E0 + 1.

Sweep group x is merged at ``E0 + X + x``, with ``X = 13`` in both sweep
modes and ``X = 15`` on a bank with CLUSTER set, whose merges take two more
cycles to combine the cluster bests. The first merge sets status sweep
partial, and the last (x = G - 1) sets sweep complete. The OSD engine is free
from ``E0 + X + G``. An empty sweep (G = 0, only in the exhaustive mode)
completes at ``E0 + 13`` with status sweep complete and scored 1, and the OSD
engine is free from ``E0 + 14``.

The load and the sweep each include the cycle of the RAM read decode (see
Memory protection). A layered schedule adds no cycles, and cluster-local OSD
adds only the two cycles of X.

Cutoff and release
~~~~~~~~~~~~~~~~~~

The cutoff of a job is the cycle whose expected time is ``c = R - 8``. It has
priority over everything else in that cycle but a flush: an event of the job at
c or later is dropped, a grant or handover at c does not happen, and an engine
held by the job is free from c + 1. The job is released with the record as it
stands after cycle c - 1.

The header beat is on the correction port in the cycle whose expected time is
R, and the ``NB = ceil(N/64)`` data beats follow in the NB cycles after it
(``NB = ceil(NC'/64)`` for a window job, see Window banks). A
job bound to a bank with SOFT set then sends ``FB = ceil(M/64)`` flip beats,
and FB = 0 for a hard bank. The packet has ``PB = NB + FB`` beats after the
header.
Each beat is presented for exactly one cycle. Once the header is on the port
the packet is committed: its data beats and its H.e check go ahead whatever
the time base does.

H.e check and slot release
~~~~~~~~~~~~~~~~~~~~~~~~~~

After release the egress checks H e xor f against s, in release order, with
f the flips the packet carried (0 for a hard job). With h the
cycle of the header (the cycle whose expected time is R), the check of a job
starts at ``Q = max(h + PB + 1, E_prev + 1)``, where E_prev is the end of
the last check scheduled before it (a flushed job has none), and ends at
``E = Q + ceil(N/8) + 6``. The check of a window job starts at
``Q = max(h + PB + 1, E_prev + 1, T_K + 1)``, so it never starts before its
syndrome has taken the carry. The check covers all N columns of every job. The slot is
free from E + 1. A mismatch under status 0, 1, 2 or 3 is an internal error; a
mismatch under status 4 or 5 is counted as an expected fallback mismatch.

Budget
~~~~~~

With both engines free, the sweep completes at
``T_L + 2 + BP + S / 4 + N_OSD + N' + 40 + X + G`` with
``BP = I (2L + 16) + L + 8``. At full size with I = 32, L = 12, N = 512 and
K <= 512 this is T_L + 2,586 with OSD-CS (G = 79), so with the cutoff lead of 8
every job completes when ``R >= T_L + 2,595``. The exhaustive sweep at lambda
16 and w = 4 has G = 315 and completes at T_L + 2,822, so ``R >= T_L + 2,831``
suffices. Cluster-local OSD completes two cycles after OSD-CS, at
T_L + 2,588. D = 3,072 leaves 477 cycles for the time between
capture and the decision beat. The erasure beats come before the decision
beat, so an erasure frame takes EB cycles more of that time (8 at full size)
and changes no formula from T_L on. So do the soft beats of a soft frame (32
at full size, against 4).

A large bank at full size (N = 4,096, M = 256, L = 96, I = 32, lambda 16)
completes OSD-CS at T_L + 2 + 6,760 (BP) + 2,088 (to E0) + 92 (sweep), that is
T_L + 8,942, so D = 9,216 covers it with 265 cycles for the frame, an erasure
frame of 69 beats included. Its H.e check takes 518 cycles, and a slot is held
about D + 584 cycles after capture, so one frame every 8,192 cycles finds a
free slot.

Flush and time-base discontinuity
---------------------------------

A discontinuity is a cycle t whose time base is not the previous cycle's plus
one, checked from the second cycle after reset. The block acts on it in the
next cycle, which has no expected time and is the flush cycle ``f = t + 1``. A
software flush has its flush cycle f in the cycle after its register write is
accepted. In the flush cycle f:

* every job in a slot whose header was not sent in f or before is flushed,
  with an error record (reason 8 for a discontinuity, 9 for a software flush,
  the job ID and the time base of cycle f - 1). When both kinds fall in one
  cycle the records give reason 8. A flushed job's slot is free from f + 1
  and the engines it held are free from f + 1.
* A job whose header was sent in f or before finishes its packet and check
  and gets no record. After a discontinuity no header can be sent in f,
  because f has no expected time. A header sent in the flush cycle of a
  software flush was committed in the cycle before it.
* Under a software flush, a frame whose admission cycle is f is decided
  normally and survives, and the collision reference after f is that job's.
  Otherwise, and always after a discontinuity, where every frame admitted in
  f is rejected (see the next bullet), the collision reference in f becomes
  the cycle ``h + 1 + PB_ref`` of the job whose header was sent in f or before
  and whose packet or gather still runs after f, with h its header cycle. When
  there is no such job the reference is cleared. A frame decided after f
  therefore cannot have its header leave inside a spared packet, on either
  time base.
* A frame whose decision beat is the discontinuity's previous cycle t - 1
  (admission cycle f) is rejected as late (reason 6), unless an earlier check
  rejects it, because its R is on the
  old time base. A frame admitted in t holds its slot in f and is flushed
  there. A software flush has no such effect.

The time base around a committed release gives these outcomes, with R the
job's release time and every job reaching exactly one of a packet or a flush
record:

======================================== =====================================
discontinuity t                          outcome
======================================== =====================================
in the cycle before the header, so the   no header, the job is flushed in
time base of t is not R - 1 in order     t + 1 with reason 8
in the header's cycle (the header was    the packet and the check complete, no
committed in t - 1)                      record
in a data beat of the packet             the packet and the check complete, no
                                         record
in the cutoff cycle                      the job is cut off in t, then flushed
                                         in t + 1 with reason 8
======================================== =====================================

A flushed job has no timed event after its flush cycle, even when the cycle
after f is its cutoff or release cycle by the expected time of f. A
discontinuity also bumps its counter, raises its interrupt and resolves a
pending bank switch in f (see below).

A header whose cycle follows a cycle with time base R - 1 leaves even when the
time base steps in the header's own cycle. The requirement that the header
leaves when the time base equals R holds on a time base that advances by one,
and the block cannot keep it for a step it has not seen yet.

Bank switch
-----------

Software writes the inactive bank, waits for every write response, marks it
valid and arms a switch with a boundary B. The arm is refused when a switch is
pending, the target bank is not valid, or B is not later than the expected time
of the cycle in which the arm is applied. It is also refused in a discontinuity
cycle and in the flush cycle after it.

* While the switch is pending, a frame with ``T_c >= B`` is bound to the new
  bank and an earlier one to the old bank.
* The active bank reported to software changes in the cycle whose expected
  time is B.
* The switch retires in the cycle whose expected time is B + D, with D as it
  was when armed. D cannot be written while a switch is pending.
* After retirement B stays as the floor: a frame with ``T_c < B`` is late,
  whatever D is, until the next switch retires and replaces the floor or a
  discontinuity clears it.
* A frame is bound with the switch state of its header beat, and the floor is
  checked as it stands at its decision beat.
* A discontinuity t while a switch is pending resolves it in the flush cycle
  t + 1. The switch completes when the active bank had already changed (in t
  or before) and is cancelled otherwise, so a step that lands on B has not
  reached it. Either way the floor is cleared, and the resolved switch has no
  active-bank change or retirement after t + 1.

An arm with B one cycle after the expected time of its cycle is valid, so the
hardware keeps B - 1 and B + D - 1 ready from the SWITCH and DELAY registers
before the arm is applied.

A bank is locked against table writes while it is the active bank, while a
switch is pending (both banks), and while a job in a slot is bound to it.

Window banks
------------

A window bank decodes a circuit-level detector error model a few rounds at a
time. Its matrix has one row per detector of W rounds and one column per
fault mechanism, and each job on it is one window. The decoder commits the
faults of the first C rounds and the next window starts C rounds later.
Software orders the matrix so that the committed faults are columns 0 to
NC - 1, and the rows by round, so that the detectors of the first C rounds are
rows 0 to SH - 1 and row i + SH of one window is row i of the next. The
detectors that the next window shares with this one must first be corrected
by the faults just committed, and the block does that itself, because the
next frame is on its way before this window's correction has left.

A bank is a window bank when WINDOW is set in its third parameter word. Its
fifth word holds NC (1 to N_MAX) and SH (0 to M_MAX), and a job uses
``NC' = min(NC, N)`` and ``SH' = min(SH, M)`` of its own bank. WINDOW is
never set together with SOFT, because a detector is the XOR of two readouts
and a circuit-level model already has the measurement errors as columns. The
erasure map, the scaling schedule, layers, clusters and the exhaustive sweep
work on window banks as on any other. A job on a window bank is a window job,
and a window frame whose header has START set starts a chain (a START job).

Carry
~~~~~

The block keeps one carry vector K of M_MAX bits. A window job decodes the
syndrome ``s = raw xor K`` on rows 0 to M - 1, where raw is the syndrome of
its frame, and rows at or above M are 0. A START job decodes ``s = raw``.
Everything that the sections above say of s, including s' and the H.e check,
takes this s.

At the end E of a window job's H.e check, K becomes
``(K xor H e_C) >> SH'``: with ``u = K xor H e_C``, row i of the new K is
``u[i + SH']`` for ``i + SH' < M`` and 0 otherwise, where H and M are those of
the job's bank and e_C is the correction it released on columns 0 to NC' - 1,
with the other columns taken as 0. A window job cut off at its deadline
commits what it released. A non-window job neither reads nor changes K.

Predecessor
~~~~~~~~~~~

The predecessor of a window job is the last window job admitted before it
that was not flushed. A job flushed before its header left has no check and
is never a predecessor, while a job whose header left before a flush keeps
its check and stays one. The predecessor is pending in the admission cycle A
when it holds its slot in A, which it does up to and including its check end
E_P. A window job takes K in the cycle

``T_K = A`` when no predecessor is pending in A, else ``T_K = E_P + 1``.

Taking K loads s, and the record's s xor f, with raw xor K as K stands at the
start of T_K, so it sees the update of E_P. A START job takes K in the same
cycle and the same way, and loads s with raw and K with 0 in T_K, so that the
last update of an old chain cannot land on the new one. A window job takes K
in T_K whatever else happens to it, also after its cutoff or its release,
unless it is flushed in T_K or before. A job whose header left before a flush
is not flushed, so it still takes K. A flushed job takes nothing.

The job's BP starts at ``S = max(A + 1, F_bp, T_K + 1)`` (see Engine grants)
and its check at ``Q = max(h + PB + 1, E_prev + 1, T_K + 1)``. A window job
whose cutoff c comes before S never starts BP: the grant at c does not happen
and the job is released with the hard decision of ep, status BP hard decision
and 0 iterations. It still takes K in T_K, and its check and commit use that
K. Because K changes only at the check end of the predecessor, and at T_K of
a START job, no two writes of K fall in one cycle.

Chain
~~~~~

The chain is a flag of the block. It is set by the admission of a START job,
in its admission cycle, and it is broken by:

* a rejected frame bound to a bank with WINDOW set, whatever the reason, in
  its admission cycle;
* every flush, in its flush cycle f, whether or not a job is flushed;
* a UE that voids the check of a window job t, in its check end E, unless a
  START job was admitted after t in E or before;
* reset.

The admission of a START job in a cycle in which the chain is broken leaves
it set. A window frame without START is rejected with reason 14 when the
chain is broken in its admission cycle A, that is when it was broken after
cycle A - 1 or A is a flush cycle. So a window frame without START whose
admission cycle is the flush cycle of a software flush, which would
otherwise survive the flush, is rejected. The chain check comes after every
other check, and a START frame mends the chain. A rejection with reason 14
writes an error record and counts in its own counter, like the others.

A UE that voids the check of window job t leaves K unknown, so K becomes 0
in E instead of the update. The window job behind t, admitted in E or before,
takes that K in E + 1 and decodes with the part of its syndrome that t would
have corrected left raw. Unless it is a START job, its memory flag is set in
E + 1, and its header carries the flag when the header is committed after
that cycle, that is when its header cycle h is E + 3 or later. When its
header left earlier, the reason-12 record and the broken chain tell software.
The chain is then broken as listed above. A UE in BP or OSD ends a job with its fallback and memory
bit as on any bank, and the chain goes on.

A bank switch between window banks keeps the chain and K, and every job uses
its own bank's NC, SH and M. The first window of an experiment, with no
earlier rounds, and the last, with the final readout of the data qubits, use
their own matrices in this way. A switch to a plain bank and back keeps them
too, because non-window jobs leave both alone.

Packet
~~~~~~

The packet of a window job carries ``NB = ceil(NC'/64)`` data beats, columns
0 to NC' - 1, and bits at or above NC' in its last beat are 0. The other
columns are decided again by the next window and are not sent. A window job
has no flip beats (FB = 0), so ``PB = NB``, and PB enters the check start as
for any job. The H.e check still covers all N columns, and its result counts
as for any job. The egress gathers all ceil(N/64) words of the correction for
that check in the cycles after the cutoff, as for any job, and one gather runs
at a time, so the collision reference counts ceil(N/64) data beats for a
window job and not the NB that it sends.

Window period
~~~~~~~~~~~~~

Software sends window t + 1 a period P after window t, with the same D.
With W_c the compute time from the BP start to the last merge
(``W_c = BP + S/4 + N_OSD + N' + 40 + X + G``, see Budget) and every check
starting at h + PB + 1, a stream of windows meets two conditions:

* Compute. Window t + 1 starts BP at E_t + 2 at the earliest and must
  complete before its cutoff, so ``P >= W_c + PB + ceil(N/8) + 17``. At full
  size (N = 4,096, M = 256, L = 96, I = 32, lambda 16, NC = 4,096) this is
  8,940 + 64 + 512 + 17 = 9,533 cycles, whatever D is.
* Slots. Window t holds its slot up to E_t, and window t + 2 needs it in its
  admission cycle, so
  ``2 P >= D + PB + ceil(N/8) + 6 - (T_L - T_c)``. A larger D makes window
  t + 2 find both slots busy, which rejects it and breaks the chain.

With P = 10,240 and D = 9,216 at that size both conditions hold and every
window takes K at admission.

Memory protection
-----------------

Every SRAM of the block keeps its words under a single-error-correcting,
double-error-detecting code, so an upset in a table word never silently
changes a decode. With no error in any RAM, every correction, status, header
field and release cycle is as the sections above give.

Code
~~~~

A RAM word is split into chunks of at most 64 data bits, and each chunk is
stored with 8 check bits of a (72,64) Hsiao code. The 72 bits of a chunk's
codeword are numbered as follows:

* bits 0 to 63 are data bits 0 to 63 of the chunk. A chunk with fewer than
  64 data bits is padded with zeros at the top, and the padding is not
  stored.
* bits 64 to 71 are check bits 0 to 7.

The parity-check matrix H has one 8-bit column per codeword bit. The column of
check bit i is the unit vector with bit i set. The columns of data bits 0 to 55
are the 56 vectors of weight 3 in ascending numeric order (7, 11, 13, 14, 19,
21, 22, 25, ..., 224), and the columns of data bits 56 to 63 are the 8 smallest
vectors of weight 5 in ascending order (31, 47, 55, 59, 61, 62, 79, 87).
Check bit i is the XOR of the data bits whose column has bit i set.

On a read the decoder forms the 8-bit syndrome of the stored codeword, with
the padding taken as zero:

* zero: no error.
* equal to the column of a stored bit: a correctable error (CE) in that bit.
  A data bit is corrected, and a check bit needs no correction.
* anything else, including the column of a padding bit: an uncorrectable
  error (UE).

Every single-bit error is corrected and every double-bit error is detected.
The priors, the bank parameters and every other register are flops without
protection.

RAMs and chunks
~~~~~~~~~~~~~~~

================ ============== ======================= ==========================
RAM              word           chunk                   reader
================ ============== ======================= ==========================
BP schedule      one slot s     table word w of the     BP engine, every pass
(per bank)                      slot (64 bits)
dense image      one column c   table word d of the     OSD loader
(per bank)                      column (rows 64d up)
column adjacency eight columns  one column, its 60-bit  H.e check
(per bank)       8w to 8w + 7   ADJ word
column store     word w of the  bits 64j to 64j + 63    OSD-CS sweep
(not banked)     packed store   of the packed word
================ ============== ======================= ==========================

A column-store word packs the non-pivot columns u[8w] to u[8w + 7] as eight
entries of ``EW = M_MAX + log2(N_MAX) + 8`` bits, entry e at bits ``e EW``
upward. Within an entry the prior takes bits 0 to 7, the original index the
next log2(N_MAX) bits, and row r of the reduced column the bit
``log2(N_MAX) + 8 + r``. The word has
``ceil(8 EW / 64)`` chunks and the last one is partly padding. A chunk with
fewer than 64 data bits (a dense chunk of the small build, an adjacency chunk,
the last column-store chunk) is padded as above.

Which reads count
~~~~~~~~~~~~~~~~~

A flag counts only for a chunk that the reader uses, because RAM powers up
with any content and some bits are never read:

================ ==========================================================
RAM              chunks that count
================ ==========================================================
BP schedule      slot s < L, table words w < SW + BW of the SCHED
                 format (the unused tail of a slot counts nowhere)
dense image      column c < N read at a sorted position below N', chunk d
                 with 64 d < M, in the load and in the labelling
column adjacency column 8w + k < N
column store     word w < ceil(K / 8), chunk j with 64 j < n EW, where
                 n = min(8, K - 8w) is the number of live entries
================ ==========================================================

A chunk that counts always counts, also in a word that is only partly used.
To keep every counted chunk written, a table load must write, for its bank,
every SCHED unit of slots 0 to L - 1, every DENSE unit of columns 0 to N - 1
and every ADJ unit that holds a column below N. The column store is written by
the elimination of the job that reads it.

Where a flag acts
~~~~~~~~~~~~~~~~~

A flag travels with its read data and acts where that data would first change
the job's record. An act of an engine is an event of the job, so it follows the
rules of every engine write: it is dropped when the job no longer holds its
slot, at the job's cutoff c or later, and in a flush cycle of the job. The act
of the H.e check comes after the release, which commits the packet and its
check, so it is always taken.

================ ======================= ==================================
RAM              reads                   act
================ ======================= ==================================
BP schedule      check pass k            C_k, the convergence decision
BP schedule      variable pass k         V_k, the hard-decision write
dense image      the load and the        E0, the OSD-0 write
                 labelling
column store     sweep group x < ceil(   the merge of group x,
                 K / 8)                  ``E0 + X + x``
column adjacency the H.e check           E, the end of the check
================ ======================= ==================================

Every pass reads every slot below L in ascending order, one slot a cycle.
Check pass 0 reads slot s in cycle ``S + s``, and every later pass reads its
slots one cycle ahead of its own start, the first in the last cycle of the
pass before:

================ ==============================
pass             cycle of the read of slot s
================ ==============================
check pass 0     ``S + s``
check pass k > 0 ``S + k T_IT + s - 1``
variable pass k  ``S + k T_IT + T_CP + s - 1``
================ ==============================

A read in cycle r sees a stored bit as it stands after cycle r - 1. A bit
that changes in the RAM at t (an upset) is therefore first seen by the read
of its slot in the first pass that reads that slot in t + 1 or later, and the
flag acts at the end of that pass. A pass that reads the slot in t or earlier
sees the old bit. The change stays in the RAM until the table unit that holds
it is written again, so every later job on the bank sees it from check pass 0
on. An error stored by a table write is always in place before the job,
because a bank is locked while a job is bound to it, so it acts first at C_0
of every job on the bank.

The load reads the dense columns in sorted order (perm[0] first). On a bank
with CLUSTER set the labelling then reads the dense column of each region
column once more, perm[0] to perm[k* - 1] in order, and no other column, so
an error in a column after the region is never seen by it. The flags of the
load and of the labelling act together at E0 as one act. The load reads
sorted position k (0 <= k < N_OSD, the positions from N' on counting nowhere)
in cycle ``E0 - N' - N_OSD - 23 + k``, and the labelling reads perm[j] in
cycle ``E0 - N' - 16 + j``. As for the schedule, a read in cycle r sees a
stored bit as it stands after cycle r - 1, so an upset of a region column's
dense word after the load has read it and before the labelling does is seen
by the labelling alone. With an inconsistent syndrome the labelling may read
any columns, and its reads count nowhere. The sweep
reads column-store word x for group x, and the H.e check reads adjacency words
in ascending order. Weight-2 groups read no RAM, and neither does the
exhaustive sweep.

A CE changes nothing in the decode, because the data is corrected. A UE acts
as follows:

================ ================================= ==========================
RAM              the job                           engine
================ ================================= ==========================
BP schedule at   no convergence decision at C_k,   BP ends, and the BP engine
C_k or V_k       no hard-decision write at V_k,    is free from the act cycle
                 no handover to OSD. The record    plus one
                 keeps the hard decision and
                 iteration count of the last
                 completed variable pass, status
                 BP hard decision
dense image,     no OSD-0 write. The record keeps  the OSD engine is free
in the load      the BP hard decision with I       from E0 + 1, as for an
                 iterations, status BP hard        inconsistent syndrome
                 decision
dense image, in  the OSD-0 write happens, and the  unchanged
the labelling    sweep releases the OSD-CS best,
only             with no combination
column store at  the merge of group x does not     the sweep ends, and the
group x          happen. The record keeps the      OSD engine is free from
                 best candidate of groups 0 to     the merge cycle plus one
                 x - 1 and its status (OSD-0 when
                 x = 0, else sweep partial). On a
                 bank with CLUSTER set it keeps
                 the result after the merge of
                 group x - 1
column adjacency the packet has left. The check    unchanged
                 is void and counts no mismatch
================ ================================= ==========================

A job whose record took a UE act from the schedule, the dense image or the
column store leaves with the memory flag set in its header. Its status says,
as always, which result was sent. Every engine occupancy after a UE is fixed
by the formulas above and does not depend on the corrupted data, so the other
slot's timing stays predictable.

Reporting
~~~~~~~~~

Each slot keeps a CE mark and a UE mark per RAM, cleared at admission. An act
with a CE whose mark is clear counts once in MEM_CE, raises the MEM_CE
interrupt bit, offers itself to the CE capture and sets the mark. An act with
a UE whose mark is clear counts once in MEM_UE, raises MEM_UE, offers itself
to the UE capture, writes an error record and sets the mark. So a job reports
at most one CE and one UE per RAM, however many of its reads hit the word.

* The record holds reason ``10 + RAM`` (10 schedule, 11 dense image,
  12 column adjacency, 13 column store), the job ID and the time base of the
  cycle before the act cycle.
* Records written in one cycle enter in the order: rejection, slot 0, slot 1.
  A slot writes at most one record per cycle, because a flushed job has no
  act in its flush cycle and a released job is never flushed.
* A capture holds the RAM, the bank (0 for the column store), the word
  address (slot, column, adjacency word or column-store word), the chunk
  and, for a CE, the codeword bit of the first event offered to it since
  software last cleared it. Within one act the first event is the one of the
  earliest read, and within a read the lowest chunk. When both slots offer an
  event in one cycle, slot 0 is captured.
* Acts enter the counters, IRQ_STATUS, the captures and the record FIFO at the
  end of the cycle after the act, as every other event does.

There is no scrubber. A locked bank takes no writes by design, and a single
upset is corrected on every read. Software recovers a bank with an upset by
loading the same code into the inactive bank, arming a switch to it and, once
the switch has retired, reloading the old bank.

Error injection
~~~~~~~~~~~~~~~

The MEM_INJECT register selects a RAM, a bank (ignored for the column store),
a chunk and one or two codeword bits. While it is armed, the next stored
write into that RAM and bank whose data covers the selected chunk is stored
with those codeword bits flipped, and the injection disarms and sets DONE.

* A stored write is a table unit that is written (a unit refused with SLVERR
  or dropped is not stored) or a column-store word written by the
  elimination. A SCHED unit covers the four table words of its slot, and
  every DENSE, ADJ and column-store write covers its whole word. A write that
  does not cover the selected chunk leaves the injection armed.
* A flip of a padding bit, or of a bit number above 71, is not stored. An
  injection of two bits of which one is padding stores a single-bit error, and
  so does one that names the same bit twice.
* A table unit is stored in the cycle after its last beat, and a column-store
  word in the cycle given below.
* The arm takes effect like any register write, in the cycle after both its
  handshakes. A write stored in that cycle is not injected, and one stored
  from the next cycle on can be. A disarm acts the same way, so a covering
  write stored in the cycle it takes effect is still injected. The injection disarms at the end of the
  cycle of the write it is applied to, so it is applied exactly once.
* Reset disarms it.

The elimination writes the column-store words in order of w, whatever the
outcome at E0. A full word w is written in cycle ``E0 - N' - 17 + k``, where k
is the sorted position of u[8w + 7] (``perm[k] = u[8w + 7]``), and a last word
with fewer than eight entries is written in ``E0 - 18``. A word whose write
cycle is at or after the job's cutoff, or in or after a flush cycle of the job,
is not written.

This is a test feature of the block. It corrupts only what a write stores.

Reset
-----

The block has one clock and one synchronous active-low reset. Reset clears
every job, slot, engine, counter, the error-record FIFO, the register file,
the bank valid bits, the pending switch, the memory-error captures and the
error injection, and selects bank 0. Table contents
are kept but both banks are invalid until software marks them valid.

The PARAM2, PARAM3 and PARAM4 words of both banks are cleared by reset, so
ERASE, ASCHED, SOFT, OSD_E, LAYERS, CLUSTER and WINDOW are off and every
boundary is 0 until software writes them, and software that writes none of
them sees the decoding of release 1.1. Reset sets PARAM5 of both banks to
NC = N_MAX and SH = 0, clears K and breaks the chain, so the first window
frame after reset must carry START. The ALPHA tables are kept like the other
tables.

Every output port is driven from a flop. The block registers i_rst_n once and
resets its logic from that register, so the logic is in reset one cycle after
the port, while the port flops take i_rst_n directly. With r the first cycle
in which i_rst_n is low and a the first cycle in which it is high again:

* In cycle r the block runs normally, so a transfer whose handshake completes
  in r is taken by logic that is not in reset. The logic is cleared at the end
  of r + 1, so nothing that transfer started (a write, a read response, a
  frame, a table burst) completes, and no response is sent for it. A master
  whose transfer is outstanding when the block is reset must treat it as lost.
* From r + 1 up to and including a, every ready, every valid and o_irq are
  low, so no port accepts a transfer while the logic behind it is in reset.
  A correction packet in progress stops after the beat presented in r, and a
  beat lost in r is not counted as an overflow.
* From a + 1, the second cycle after reset, every port accepts transfers,
  except that the table port's W channel waits for its AW as AXI allows.

AXI and AXI4-Stream masters hold VALID low in reset. A VALID that is high
anyway is not taken before the second cycle after reset, and a transfer
offered in the first cycle after reset completes in the second.

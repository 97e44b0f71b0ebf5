Lempa-BPOSD microarchitecture
=============================

We build the block from the units below, all on one clock. The specification
fixes the cycle of every observable event, so every unit boundary below is
also a timing contract. Port lists are in lbo_top.sv, and shared constants and
types in lbo_pkg.sv, which imports the build's lbo_cfg_pkg (N_MAX, M_MAX, N_OSD
and L_MAX).

Units
-----

================= ==========================================================
unit              job
================= ==========================================================
lbo_ingress       stream framing, bank binding, admission checks, R
lbo_job_seq       two slots and their records (lbo_slot_rec: record, pivot
                  map and cutoff time), engine grants, cutoff, flush, the
                  carry of window jobs (lbo_carry)
lbo_bp_engine     BP engine top: lbo_bp_router, lbo_benes (two), M_MAX
                  lbo_cnp lanes, M_MAX lbo_vnp banks of N_MAX / M_MAX
                  columns
lbo_osd_engine    OSD engine top: lbo_sorter, loader, lbo_gf2_elim,
                  lbo_cluster_label, lbo_osd0, lbo_osd_cs (with
                  lbo_cs_lookup, lbo_cs_score and lbo_cluster_best)
lbo_cs_lookup     candidate lookup of the sweep: lbo_cs_gen, the pair table,
                  and per lane the flipped positions, limits and cluster
lbo_cs_score      candidate scoring of the sweep: lane select, eight
                  lbo_cs_eval, the group minimum and its improvement flag
lbo_egress        gather, timed release, overflow, and the H.e check in
                  lbo_he_check
lbo_code_store    table port, both banks, locks, bank switch
lbo_regs          AXI4-Lite registers, counters, error-record FIFO, interrupt
lbo_mem_regs      memory-error captures and injection register of lbo_regs
lbo_time_ref      registered time base, discontinuity detection
lbo_ram_1p        one-port RAM wrapper, flops up to 4,096 bits, else ASAP7
                  fakeram macros: fakeram7_256x32 for widths up to 32,
                  fakeram7_64x256 up to 64 words, fakeram7_128x64 for
                  widths up to 96, else fakeram7_256x256, stacked in depth
                  where the RAM is deeper than the macro, with an optional
                  hold register on the read data
================= ==========================================================

Conventions
-----------

* An event "at t" is a one-cycle pulse in cycle t. The receiver registers its
  effect at the end of t.
* RAM reads have a latency of two cycles, because every SRAM read is decoded
  and registered behind the RAM. The corrected data is valid in the second
  cycle after the enable and holds until the data of the next read.
* Engines get the parameters and priors of their bound bank, selected in
  lbo_top by the bank the sequencer holds for the engine.

Time reference
--------------

lbo_time_ref holds the only registers of the raw time base. o_time_prev is the
time base of the previous cycle, so its value plus one is the expected time of
the current cycle. o_step_now compares the time base with that value and is
high in a discontinuity t. It is a combinational output and only loads flops.
o_time_step is o_step_now registered, so it is high in the flush cycle
f = t + 1. The unit takes the reset input itself rather than the registered
reset, so that the compare starts in the second cycle after reset.

A timed event at time X is decided in the cycle before it. The unit keeps
X - 1 in a register and loads the event flop with
``i_time_base == X - 1 && !i_step_now``. The event then fires from that flop in
the cycle whose expected time is X, and never in a flush cycle of a
discontinuity, which has no expected time. The code store decides the
active-bank change and the switch retirement by the same rule.

================= =========== ======================= ========================
event             decided in  register compared       flop that fires it
================= =========== ======================= ========================
cutoff c = R - 8  c - 1       R - 9 (lbo_slot_rec)    cut_hit_r in lbo_slot_rec
header at R       R - 1       R - 1 (lbo_egress)      port flops in lbo_egress
================= =========== ======================= ========================

Magnitude compares on the time base (future, late, floor, arm) use
o_time_prev, never the input.

Ingress
-------

The ingress admits or rejects a frame in A = T_L + 2 over two stages. All
work on the capture time and D that does not need the time base is done in
the decision beat, so the stage that sees the time base only compares.

* T_L, the decision beat: the frame flags, the low 16 bits of R = T_c + D and
  their carry, the low 16 bits of the late bound T_c + D - 16 with flags for a
  negative bound and a carry out of the low part, T_c's upper 48 bits plus
  one, PB_ref of the bound bank, the kind check and the floor compares.
* T_L + 1, where i_time_prev is T_L: the future test (T_c > T_L) and the late
  test by compares on the 48/16 split. The age T_L - T_c is below 2^16 when
  the upper parts are equal, or differ by one with a borrow from the low part,
  and only then does its low part meet the bound. R is completed by a select
  between T_c's upper part and the stored increment. The lead R - T_L is
  taken from the low 16 bits alone, which is exact for every frame that passes
  the future and late tests, because the lead is then between 16 and D. The
  collision test (lead at most the reference count of this cycle), the
  rejection time stamp, the bound bank's WINDOW bit and START with a flag for
  a window frame without START are registered here. A frame decided on its
  header beat has its bank bound only from this cycle.
* A: the busy check, a discontinuity flush in A (i_time_step, reason 6), the
  collision, and last the chain test (reason 14), which is that flag ANDed
  with chain_r clear or i_flush. The outcome and o_adm_* come from the
  stage-two flops through this logic alone.

The lengths of each bank (SB, EB, SB + EB and PB_ref) and its SOFT, ERASE and
WINDOW bits are flops that follow the bank parameters a cycle behind, so no
length is computed on the beat path. The collision length of a window bank
counts ceil(N/64) data beats, the words that the egress gathers, rather than
the NC' columns its packet sends. The kind bits and START are taken at the header beat
and compared with the bound bank's SOFT, ERASE and WINDOW in the decision
beat. A mismatch
is held in stage one and gives reason 3 after the disabled and bank-invalid
checks, and the decision beat stays the one of the bound bank's length.

The collision reference is kept as a count of the cycles from the current
cycle to it, 17 bits wide and held at 0 once the reference has passed, so it
keeps its place across a discontinuity. A count below 16 rejects no frame,
because a frame that it could reject is late. Reset clears the count, and a
flush that spares no running packet or gather leaves it below 16 (at most 9,
for a window job whose gather ends after its packet). The count of a cycle (ref_now) is
chosen as follows:

* in a flush cycle, i_sent_ref from the egress, the count of the last packet
  whose header was sent,
* in A + 1 after an admission, a candidate loaded in A from stage two with
  ``lead + PB_ref - 2``,
* otherwise the count flop, which takes ref_now less one.

The candidate is loaded for every decided frame and selected by a flop of
o_adm_valid, so the outcome drives no wide load enable. An admission in a
flush cycle of a software flush selects its candidate in the next cycle, so
it wins over the flush.

A syndrome beat is registered and written into the syndrome and mu flops in
the next cycle, where a soft beat's eight bytes become their signs and
``min(|v|, 63)``. The flops are not copied down the pipeline, because the next
frame's first syndrome beat is written at the end of the cycle after
admission at the earliest. Stage two keeps a mask of the checks below M of a
soft frame, and o_adm_mu reads 63 outside it.

o_syn_tready is the flop ready_r on the port reset (i_port_rst_n, the reset
input itself). It is set at the end of the first cycle after reset, while the
ingress logic on the registered reset leaves reset at the same edge.

Sequencer and engines
---------------------

The sequencer keeps for each slot a record (lbo_pkg::slot_rec_t) and a pivot
map, which holds the pivot column of each row (see Large matrices). Every
engine write carries a job_tag_t (slot and a 4-bit admission count). A write
is taken only when the slot is busy, the tag matches, and the slot has not
been cut off, including in the cutoff cycle.

lbo_slot_rec forms R - 9 in halves, the low one in the admission cycle A and
the high one in A + 1, and the slot is armed from A + 2. cut_hit_r is
loaded in c - 1 when the slot is busy, armed, not cut and not freed in that
cycle. In c the cutoff takes effect unless the slot is flushed in c.

An engine is granted to the waiting slot whether or not that slot stops in the
same cycle, and only the start pulse is held back for a stopping job. This
keeps the cutoff and the flush off the engine's tag, bank and syndrome.

lbo_slot_rec keeps s xor f in a register of its own beside s, loaded with s
at admission and with s xor i_flips at every taken hard-decision write. The
OSD engine's syndrome is then a slot select of flops, as in release 1.2, and
the handover path has no XOR in it. A convergence writes no flips, so the
record keeps f_k of the hard decision it converged on, and OSD results keep
the flips of the handover.

The flush cycle f is a cycle with i_time_step (reason 8) or the software
flush pulse (reason 9), and reason 8 wins when both fall in one cycle. In f
every busy slot is flushed unless its header was sent before f or is on the
port in f (o_released_valid in f). The record carries i_time_prev, the time
base of f - 1. A frame admitted in f goes into a free slot and is not
flushed.

Memory-error acts of the engines are taken under the same rule as every
engine write. The act of the H.e check belongs to a released job and is always
taken. lbo_slot_rec keeps mem_error and, per RAM, a CE mark and a UE mark, all
cleared at admission. A slot's report sets ce or ue only when the mark of that
kind for the act's RAM is clear. A UE with a clear mark also writes a record
(reason 10 + RAM, the job ID and i_time_prev) on the slot's record lane, which
otherwise carries its flush record.

* A taken BP act with a UE sets mem_error and moves the slot to its done
  phase, where it waits for its cutoff with no handover. The BP engine is free
  from the next cycle and is granted to a waiting job then.
* A taken OSD act with a UE sets mem_error. It comes with o_done, which frees
  the OSD engine as an inconsistent OSD-0 or the last merge does.

BP engine:

* i_start in cycle S with the tag and syndrome. o_busy is high from S + 1 until
  the engine is free, and low in the cycle of i_start.
* o_conv at C_k, o_hd_wr with o_hd and o_iters at V_k, o_done at C_I, as the
  specification gives, each with o_tag.
* i_param is sampled at i_start. i_prior must hold the bound bank's priors for
  the whole job, because the banks reload them at every variable pass.
* o_iters is I at o_done. o_hd bits of columns at or above N are 0, and o_post
  of those columns is undefined. The columns below N are a registered mask,
  settled two cycles after i_start.
* Column j is held in bank j mod M_MAX at index j div M_MAX. A bank takes its
  fields of the schedule row at ``SCHED_BANK_BASE + BANK_SLOT_W p``, the valid
  bit lowest and the index above it. A send reads one entry by index and
  registers it. An add reads, adds and writes one entry in the same cycle,
  because a column can take messages in consecutive slots.
* After o_done the engine holds o_post until i_release (in cycle H, the same
  cycle as the OSD i_start) and is free from H + 1. After o_conv it is free
  from C_k + 1. i_abort in any cycle makes it free from the next cycle.
* Schedule reads take two cycles. The first check pass of a job reads slot s
  in S + s, and its lanes update straight from the network output, skipping
  the extrinsic register, because that pass has no old message to subtract.
  Every later pass reads each row a cycle ahead, the first one in the last
  cycle of the pass before, so every pass sees its rows in the same cycles
  as with a one-cycle read. The engine reads no slot at or above L, so
  o_sched_rd_use is high with every read.
* Flags of an aborted job are dropped with it, and no read follows a UE act.
* o_flips comes with o_hd_wr at V_k and carries ``f_(k+1)``. i_mu and SOFT
  of i_param3 must hold for the whole job like i_prior, because the lanes
  read them at every check pass start and at every flip. A lane at or above M
  has no edge and s = 0, so its sign stays positive and it never flips,
  whatever its mu.
* A soft lane starts its state with min1 = mu, min2 = 63 and idx set to the
  all-ones slot index ``2^SLOT_W - 1``, which no schedule slot uses, so every
  data edge takes min1 while the syndrome node holds it. Ties keep the
  syndrome node, because an edge replaces min1 only when it is strictly
  lower.
* The lane takes its flip in the last cycle of the check pass, one cycle after
  finish, from the min1, min2 and sign that finish has scaled. This keeps the
  compare with mu off the scaling path. The lane keeps s xor its flip, which
  is the parity that the next convergence decision needs, so the convergence
  output has the depth of a hard lane.
* The lanes begin the state of check pass 0 in S + 1 and of every later pass
  in its first cycle. The begin of pass 0 also loads s as the parity to meet,
  which clears the flip. The lanes sample the syndrome in every cycle in
  which the engine is idle, the last of them being S. i_start so drives no
  lane, and the wide begin and sample nets come from the router's registers.

OSD engine:

* i_start in cycle H samples i_post. o_busy is high from H + 1 until the
  engine is free.
* The loader reads one dense column a cycle for each of the N_OSD sorted
  positions, with o_dense_rd_use (table word d of a position below N' counts
  when 64 d < M), and takes the column and i_dense_rd_flag two cycles later.
  It keeps the first CE and the first UE of the load for E0.
* o_map_wr writes map entries as the OSD columns retire, before E0. The sort
  length and N' are worked out at i_start.
* o_osd0_wr at E0 with o_rank, o_inconsistent and o_sol0 (the solution on the
  pivot rows). A load with a flag pulses o_mem_ev at E0 with o_mem_ram =
  RAM_DENSE and the kept flags. With a UE there is no o_osd0_wr, o_done is at
  E0 and the engine is free from E0 + 1.
* o_best_wr at every merge, E0 + 13 + x (E0 + 15 + x on a cluster bank), with
  the current best pivot-row solution, flipped columns (original indices,
  ``REC_FLIPS_MAX`` slots, valid from slot 0 up except for a combination of
  cluster bests, see Cluster bests) and the count scored. o_best_complete with the last merge. o_done with the last
  merge, or at E0 when inconsistent or after a dense UE.
* i_param3 is sampled at i_start. An exhaustive sweep reads no column-store
  word and so has no RAM_CSTORE act. An empty one (ORDER 0 or lambda' = 0)
  issues a single group with no live lane, so its only merge writes OSD-0 with
  scored 1, o_best_complete and o_done at E0 + 13.
* Weight-1 group x reads its column-store word at E0 + 3 + x, with a use mask
  that counts the chunks holding a live entry, and the word's flags travel
  with the group. A merge with a flag pulses o_mem_ev with RAM_CSTORE. With a
  UE that merge has no o_best_wr, o_done is in its cycle, the groups behind it
  are dropped and the engine is free from the next cycle.
* A column-store injection in i_inject (chunk below CSTORE_CHUNKS) is applied
  to the next word written, and o_inject_used pulses in the cycle after it.

Inside the OSD engine lbo_osd0 hands the sweep its inputs at E0: K, the
signed per-pivot-row deltas (``-p`` of the pivot column where the
OSD-0 bit is 1, ``+p`` where it is 0, 0 on non-pivot rows), the column store
read port (eight reduced columns with original index and prior per word) and
the buffer of the first 16 non-pivot columns. The column store is an
lbo_ram_ecc of CSTORE_WORD_W bits in 64-bit chunks, encoded by lbo_ecc_enc at
the write. A part word is written with its dead entries zeroed, so its check
bits never depend on an earlier word. The sweep ranks candidates by
their cost minus the OSD-0 cost, which orders them exactly as their costs, so
the OSD-0 cost itself is not computed.

lbo_osd_cs issues the groups, reads the column store, looks up the candidates
through lbo_cs_lookup and merges each group winner into the best so far.
lbo_cs_score holds the scoring between the lookup and the merge. Its select
stage forms each lane's mask and weight from the lambda buffer or the column
store word, eight lbo_cs_eval score the lanes, and two compare stages reduce
the group to its winner, a lower lane keeping a tie. The winner's buffer
positions become column indices there, and its improvement over the best is
registered with it, so the merge takes that flag from a flop. Every lane of
the cost stage also goes to lbo_cluster_best. Group x is in the cost stage in
E0 + 11 + x and its winner at the merge in E0 + 13 + x. i_drop clears every
valid bit of the unit's pipeline in the next cycle (assertion
a_drop_empties), as the flush of the sweep does.

================== ============================ ==============================
port               width                        meaning
================== ============================ ==============================
i_drop             1                            abort, or stop on an
                                                uncorrectable group
i_valid            1                            a group in the wait cycle
i_last             1                            it is the last group
i_buffered         1                            its lanes come from the lambda
                                                buffer
i_pos              ``EVALUATORS`` x             buffer positions of the
                   ``FLIPS_MAX`` x 4            flipped columns
i_flip_valid       ``EVALUATORS`` x             flipped columns in use
                   ``FLIPS_MAX``
i_set              ``EVALUATORS`` x             one-hot set of the positions
                   ``LAMBDA_MAX``
i_ok               ``EVALUATORS``               lane holds a candidate
i_counts           ``EVALUATORS``               lane counts for a cluster
i_cluster          ``EVALUATORS`` x             cluster id of the lane
                   ``CLUSTER_ID_W``
i_cstore_rd_data   ``EVALUATORS`` entries       column store word of the group
i_cstore_rd_flag   ``mem_flag_t``               its CE and UE flags
i_lbuf             ``LAMBDA_MAX`` entries       lambda buffer
i_delta            ``M_MAX`` x ``DELTA_W``      per-pivot-row cost deltas
i_best_cost        ``COST_W``                   cost change of the best so far
i_best_moves       1                            the merge in this cycle moves
                                                the best
o_lane_valid       1                            a group in the cost stage
o_lane_counts      ``EVALUATORS``               lane counts for a cluster
o_lane_cluster     ``EVALUATORS`` x             cluster id of the lane
                   ``CLUSTER_ID_W``
o_lane_cost        ``EVALUATORS`` x ``COST_W``  cost change of the lane
o_lane_mask        ``EVALUATORS`` x ``M_MAX``   mask of the lane
o_lane_flip_valid  ``EVALUATORS`` x 2           first two flipped columns in
                                                use
o_lane_flip_col    ``EVALUATORS`` x 2 x         first two flipped columns as
                   ``COL_W``                    column indices
o_valid            1                            group winner at the merge
o_last             1                            it is the last group
o_flag             ``mem_flag_t``               read flags of the group
o_ok               1                            the group held a candidate
o_below            1                            winner below the best so far
o_cost             ``COST_W``                   winner's cost change
o_mask             ``M_MAX``                    winner's mask
o_flip_valid       ``FLIPS_MAX``                winner's flipped columns in use
o_flip_col         ``FLIPS_MAX`` x ``COL_W``    winner's flipped columns as
                                                column indices
o_count            4                            candidates in the group
================== ============================ ==============================

Egress:

* o_cut_valid with o_cut_slot at the cutoff c. The record is frozen from c + 1.
* The egress samples the frozen record for the NB beats in c + 1 to c + NB
  into a per-slot buffer. N and NB of the slot's bank are registered at c,
  because the gather's slot select already fans out to the whole record. The
  egress keeps N, ceil(N/64), ceil(NC'/64) and the last-beat columns of each
  bank in flops loaded every cycle, so the cutoff only selects them by the
  slot's bank and WINDOW. The bank stays locked while its job is held, so
  the flops hold the values of cycle c. It stores the header word and
  R in c + 1, forms R - 1 in c + 2 (low half) and c + 3 (high half), and arms
  the slot from c + 4.
* Flip beats need no gather. They are selected from the record's flips, 64
  checks a beat, as they are loaded into the port flops, because the record
  stays frozen until the slot is freed at E, after its packet.
* In R - 1 an armed slot whose R - 1 equals the time base, with no
  discontinuity (i_step_now) and no flush in that cycle, commits its header:
  the header word is selected into the port flops. No commit falls inside a
  packet, so the port data picks the header whenever no packet is being sent,
  and the time-base compare reaches only the load enable of the port data.
  Data beat b is loaded in R + b - 1 and is on the port in R + b. The buffer
  word of the next data beat is picked by a one-hot select that shifts by one
  word a beat, so the port flops see an AND-OR of the buffer words of both
  slots (128 at full size) rather than a multiplexer on slot and word count.
* o_released_valid is high in R, from the flop that marks the header on the
  port. The H.e check starts at Q and o_free_valid pulses at E. The sequencer
  frees the slot at the end of E.
* The check issues one adjacency read a cycle, with o_adj_rd_use set for each
  column below N. Data and flags arrive two cycles after the issue, and the
  check then takes a cycle each to decode the rows, accumulate, compare in
  groups and merge the compare, so E = Q + ceil(N/8) + 6 (HE_FILL = 7).
  The compare takes s xor f of the record, loaded at Q, and f is 0 for a
  hard job.
* The first CE and the first UE of the check leave at E on o_mem_ev with
  o_mem_slot and o_mem_flag. A UE voids the check, so o_ev_he_error and
  o_ev_he_fallback stay low.
* The header word takes bit 20 from mem_error of the frozen record. PB is
  stored with the header, NB plus FB for a record with the soft bit set.
* i_flush in f disarms every slot and stops a gather whose header is not
  committed. A committed packet keeps its beats, its gather and its check.
* o_sent_ref is a down-counter loaded at the commit with 1 + PB_ref of the
  committed job, so it reads 1 + PB_ref in the header cycle h and counts the
  cycles to h + 1 + PB_ref, holding at 0. PB_ref is ceil(N/64) plus FB, stored
  per slot with the header, so a window job counts every gathered word. The
  ingress takes it in a flush cycle as the collision reference.
* A beat on the port with i_cor_tready low is lost. o_ev_overflow pulses in
  the next cycle for the first lost beat of a packet.

The correction port is driven only by flops:

============== ==============
port           flop
============== ==============
o_cor_tvalid   cor_valid_r
o_cor_tdata    cor_data_r
o_cor_tuser    cor_user_r
o_cor_tlast    cor_last_r
============== ==============

They take the port reset (i_port_rst_n), so a beat shown in the first cycle
of reset is the last one and the port is quiet from the second cycle of reset.
The logic behind them runs through that first cycle and is cleared a cycle
later. An overflow of a beat lost in the first cycle of reset reaches the
registers while they are in reset and is not counted.

Gather rule for OSD statuses: a pivot column takes the best solution's bit on
its row, and any other column is 1 when it is one of the valid flipped columns.
Columns at or above N are 0. The pivot map holds a column per row, so the
gather scatters the rows onto its beat. Each valid row whose column falls in
the beat is decoded to one of 64 bits, and every bit ORs its rows once for the
pivot flag and once with the rows' solution bits. The solution is sampled with
the map, from the record frozen at the cutoff.

Code store
----------

Both banks' PARAM, PARAM2, PARAM3, PARAM4 and PRIOR are flops, and every bank
output is visible at all times. The priors stay in flops at full size (65,536
bits for both banks), because the BP banks reload every prior at each variable
pass. Reset clears PARAM2, PARAM3 and PARAM4 only. SCHED, DENSE and ADJ are
lbo_ram_ecc instances per bank, and SCHED is split into sub-RAMs of four table
words (one table unit), so a schedule unit is written without a write mask.
A sub-RAM is max(L_MAX, 64) deep. The layout build's 12 slots would otherwise
fall to flops, whose read multiplexer loads the read request that every
sub-RAM repeats. The read ports carry a bank select, and data and flags come
back two cycles after the read. A locked bank is never written, so reads and
writes never meet on one RAM.

lbo_tbl_axi takes one burst at a time. It gathers each unit in a buffer and
writes it in the cycle after the unit's last beat, so every write has taken
effect when BVALID rises two cycles after the last beat. PARAM, PARAM3,
PARAM4 and ALPHA words are checked on their beat, and a word that fails is not
written. PARAM takes N from bits 12:0 and L from bits 38:32 (1 to L_MAX).
AWREADY, WREADY and BVALID are flops loaded with a decode of the next
state, and BRESP is the error flop itself. lbo_tbl_axi and lbo_regs take
both resets: i_port_rst_n (the block's reset input) clears the port flops, and
i_rst_n (rst_n_r) the logic. In the last cycle of the logic reset the port
flops load the idle port (the readies high except the table port's WREADY, the
valids and o_irq low), because the state they decode is only cleared at the
end of that cycle.

The table map is decoded from the bases in lbo_pkg. The small and layout
builds keep the 64 KiB banks of release 1.4, and the full build has 256 KiB
banks with the bank in address bit 18. A table owns the offsets from its base
up to the next base above it, and words past its size are refused. The word
offset width follows the map. The schedule unit is taken straight from the
address bits below the table's span, which holds because the base is aligned
to the span, and all slots are matched against it in parallel, so no chain of
L_MAX compares lies on the address path. The slot hit selects its start unit,
which gives the chunk.

lbo_bank_switch handles an arm in three stages after the request, which comes
in the cycle the SWITCH_ARM write takes effect:

* The request loads B and D - 1. lbo_regs refuses the write while a switch is
  pending, so these registers also serve the pending switch.
* arm1 forms the low halves of B - 1, B - 2 and B + D - 1 and the high half of
  B plus and less one. arm2 selects the high halves and compares B - 2 with
  o_time_prev in 16-bit chunks.
* arm3 merges the chunks and applies the arm. The arm is therefore checked
  against o_time_prev of arm2 plus two, which is the expected time of arm3. A
  discontinuity in arm2 makes arm3 a flush cycle, and o_step_now marks a
  discontinuity in arm3 itself. Both refuse the arm.

The active-bank change and the retirement fire from flops loaded in the cycle
before with ``i_time_base == X - 1 && !i_step_now`` (X is B or B + D). No event
is loaded in a flush cycle, where the pending switch is resolved instead.

Timing structure
----------------

* The Beneš networks are registered every few stages. The check pass is
  L + 8 cycles from its start to the convergence decision, and the variable
  pass L + 8 cycles to the new hard decision. The router's pass counter is
  ``$clog2(L_MAX + 9)`` bits wide, one count past the longest pass.
* The effective priors (the erasure mux over all N_MAX columns) are
  registered in lbo_bp_engine, and the banks load them a cycle after the
  router asks. That is still ahead of the first send and the first add of the
  pass, so no cycle changes (assertion a_load_late).
* A lane selects the sign bit of a slot from its L_MAX sign bits, and the
  min2 choice, a cycle before it forms the message, to keep the wide select
  off the negation. The router drives both slot numbers one stage earlier for
  this. The state they read does not change in between, because the old
  state is held for the whole check pass and the current state for the whole
  variable pass.
* The loader shifts in all N_OSD sorted positions, and positions at or above
  N' enter as zero columns, so sorted column 0 reaches the retire position.
  The sorter's histogram pass counts, for every key, the columns below it, so
  no separate prefix pass is needed.
* Each sort pass covers ``max(ceil(N/8), N_OSD/8)`` groups of eight columns,
  so every OSD position is written when N < N_OSD, and the sort is done
  2G + 3 cycles after its start (G groups a pass). The snapshot keeps only
  the 6-bit bins. A column at or above N gets the last key from a compare on
  the group counter as its group enters the pass, so N_MAX compares with N
  are avoided. The permutation table keeps N_OSD positions with eight writes
  a cycle, and a write at a position from N_OSD on is dropped.
* The lookup of the retiring column's index and effective prior starts three
  cycles ahead of its step, positions 0 to 2 in the last three load cycles.
  The prior read selects one of N_MAX columns in two registered steps, first
  within each group of ``2^(COL_W/2)`` columns (64 at full size) and then
  between the groups.
* The elimination pivot loop is one cycle per column. A column retires one
  cycle after its step, and rank, pivot rows and the reduced syndrome are final
  two cycles after the last step. The full row operation
  lands a cycle later, only the next column's bits are forwarded, the pivot
  search for the next column runs for both values of the pivot row's bit, and
  the one-hot pivot that fans out to the array is a separate register from the
  one in the loop.
* lbo_gf2_elim takes the OSD engine's i_abort, which comes late from the
  sequencer's cutoff and flush compare. A step in the abort cycle sets no
  retire flag, so its column never retires. The array, the pivot rows and the
  syndrome column still take that step, and the next job reloads or clears
  them. The abort so reaches the D input of one flop and stays off the
  advance enable of the array and off the pivot loop.
* The sweep's masked sums are carry-save trees, pipelined over the 13-cycle
  start-to-merge latency.
* The labeller's id loop is one cycle per column and remaps an 8-bit set. The
  sets that a column touches are formed a cycle ahead from the check state,
  which lags two columns, and two sharing bits found from the columns
  themselves bring them up to date.
* The cluster bests take two stages after the OSD-CS merge, one for the
  per-cluster update and one for the combination, and the record choice is
  compared a cycle before the cluster merge.
* lbo_osd0 gates only the column store's write enable and the injection-used
  pulse with i_abort. The address select and the injection flip take the
  write request without it, which keeps the abort off the RAM's address and
  data pins. A write never meets a read, so the select holds. The abort also
  clears the full-word flag that a retire in the abort cycle raises, and no
  column retires after the abort cycle, so an aborted job has no write, no
  injection and no map write from the next cycle on (assertion
  a_quiet_after_abort).
* The sequencer builds its column masks (columns below N) from the 64-column
  word of N and the bit within it, which is one gate a column at 4,096
  columns. It uses a copy of each bank's N registered a cycle late, which
  keeps the parameter ports off the hard-decision flops, and the bank is
  locked wherever a mask is used. Admission selects between the masks of the
  two banks, and the mask of a BP hard decision follows the engine-owner
  flop rather than the event's tag.
* 64-bit additions (R, B + D) take two cycles.
* Every path from i_time_base ends at a flop, through one 64-bit equality
  compare (see Time reference).
* Every output port of lbo_top is a flop output, and lbo_top adds no logic on
  them. lbo_top registers i_rst_n once and every unit's logic is reset from
  that register (rst_n_r), while the port flops (readies, valids, responses,
  o_irq) are reset by i_rst_n itself. The ports are so quiet from the second
  cycle of reset, and no transfer is taken while the logic behind the port is
  in reset. The registered reset also gives the reset tree a whole cycle.
* An event flop loaded in a flush cycle is qualified with the flush, so a job
  or switch that the flush removes has no event in the next cycle.

Large matrices
--------------

A bank holds up to N_MAX columns (4,096 at full size), while the elimination
array, the loader, the column store, the labeller and the sweep stay N_OSD
wide (512), which is what N_MAX was in release 1.4. The sorter ranks all N
columns and passes the first N' sorted positions on. Inside the OSD units the
widths of positions and counts are OSD_COL_W and OSD_CNT_W, and a column store
entry keeps the original column index in COL_W bits. The schedule has L_MAX
slots, and a lane keeps L_MAX sign bits.

The state that grows with N_MAX was placed as follows (sizes at full size):

=========================== ============================== ===================
state                       kept as                        size
=========================== ============================== ===================
pivot map, per slot         M_MAX entries {valid, column}  256 x 13 bits
                            (pivot_col_t), flops
hard decision, per slot     flops                          4,096 bits
erasure map, per slot       flops                          4,096 bits
egress buffer, per slot     flops                          4,096 bits
sorter snapshot             6-bit bin per column, flops    4,096 x 6 bits
bank posteriors             M_MAX banks of N_MAX / M_MAX   4,096 x 10 bits
                            registers
lane sign bits              L_MAX per lane, flops          96 x 256 bits
priors, per bank            flops                          4,096 x 8 bits
DENSE, ADJ, SCHED, per bank lbo_ram_ecc, macros            see Memory
                                                           protection
=========================== ============================== ===================

Pivot map. The column map of release 1.4, a pivot flag and row for every
column, would take N_MAX x 9 bits a slot, or 74 kbit for both slots at full
size. Only OSD columns can be pivots, each on its own row, so we keep the map
by pivot row instead, as the column of each pivot row with a valid bit, about
6.7 kbit for both slots.
Admission clears only the M_MAX valid bits. A pivot write sets the entry of
its row, and a non-pivot write leaves the map alone, because every OSD column
is retired once per job and the admission has already marked it non-pivot.
The map so gives the same answer as the 1.4 column map, and assertion
a_pivot_row_once checks that no row takes a second pivot. The egress scatters
the rows onto each 64-column beat (see Egress).

Hard decision, erasure map and egress buffer stay in flops. BP writes the
whole hard decision in one cycle and the banks read the whole erasure map at
every variable pass, so a RAM would need wide ports on both. The egress
buffer is written a beat a cycle by the gather and read through the one-hot
select.

The variable-node banks keep their posteriors in registers with one send read
and one add per cycle. The sorter's snapshot holds the bins alone, and the
test for N moved to the pass (see Timing structure). The priors stay in flops
in the code store. The BP engine registers their effective value over all
N_MAX columns, and the OSD engine reads one column in two steps.

Erasure map and scaling schedule
--------------------------------

Both inputs of release 1.2 are carried by the existing units. No RAM is
added, and no phase formula changes.

================= ==========================================================
unit              change
================= ==========================================================
lbo_tbl_axi       PARAM word 1 (PARAM2) and the ALPHA table, each unit
                  range-checked before it is written
lbo_code_store    o_bank_param2 (bank_param2_t per bank, cleared by reset)
                  and o_bank_alpha (alpha_sched_t per bank, in flops, kept
                  over reset), both visible at all times
lbo_ingress       frame length SB + EB of the bound bank, the map gathered
                  from the erasure beats into o_adm_erase
lbo_job_seq       the map in lbo_slot_rec beside the syndrome, the admission
                  hard decision of ep, the BP and OSD owners' maps
lbo_bp_engine     the effective prior on the banks' live prior path, and
                  alpha_k from the router
lbo_osd_engine    the effective prior on the loader's prior read
================= ==========================================================

``lbo_pkg::eff_prior`` (one column) and ``lbo_pkg::eff_priors`` (all
columns) hold the only copy of the rule. Each consumer passes its prior, its
map bit and its bank's ERASE and ERASE_LLR through them.

* The ingress keeps SB, EB and SB + EB of each bank in registers that follow
  the bank parameters a cycle behind, which keeps the parameter ports off the
  decision beat, and counts the bound bank's SB + EB beats to the expected
  last beat. A bound bank is locked, so its lengths are settled long before
  its frames arrive. o_adm_erase comes with
  o_adm_valid and has the bits of columns at or above N cleared, and all bits
  cleared when ERASE is clear. The ingress never stalls, and a rejected frame
  is consumed whole as before.
* lbo_slot_rec stores o_adm_erase at admission. The admission hard decision is
  the sign of ``eff_priors`` of the bound bank, masked to columns below N.
* o_bp_erase is the map of the slot that holds the BP engine, and o_osd_erase
  that of the slot that holds the OSD engine. Each is stable from the engine's
  i_start until the engine is free, like o_bp_bank and o_osd_bank. The OSD
  engine's priors, PARAM2 and dense read bank come from o_osd_held_bank, a
  flop loaded at the OSD grant, because none of them is used in the start cycle.
* lbo_bp_engine takes i_param2, i_alpha_sched and i_erase of its job, like
  i_prior, for the whole job. The variable-node banks load
  ``eff_priors`` of i_prior, i_erase and i_param2 at BP start and at every
  variable pass.
* The router decides alpha_k a pass ahead and drives it on o_alpha before the
  check pass k finishes, where the lanes scale min1 and min2 once and keep the
  scaled state, so the message that check pass k + 1 rebuilds and subtracts
  is scaled by the same alpha_k. With ASCHED clear o_alpha is the PARAM alpha
  in every pass, as in release 1.1. The router samples ASCHED at i_start with
  the other parameters and reads the ALPHA table live, because the job's bank
  is locked until it is released. alpha_k is loaded when iteration k begins,
  a whole check pass before the lanes scale with it.
* The router also registers at i_start whether the bound bank has N > N_OSD
  and drives it on o_round for the whole job. The lanes add 8 to
  alpha_k x mag before the shift when it is set, so a wide bank rounds to
  nearest in the same finish cycle, and a bank of N_OSD columns or fewer keeps
  the floor.
* lbo_osd_engine takes i_param2 and i_erase of its job. The retire lookup
  registers ``eff_prior`` of the prior and map bit of the retiring column,
  after the two-step read, so every soft weight downstream is the effective
  prior and the load takes N_OSD + 5 cycles.

Soft syndromes and exhaustive sweep
-----------------------------------

Release 1.3 adds no RAM. mu, s and the flips are flops beside the syndrome,
and the exhaustive sweep reads only the lambda buffer. PARAM3
(``lbo_pkg::bank_param3_t``) reaches every unit that needs it from the code
store, like PARAM2.

================= ==========================================================
unit              change
================= ==========================================================
lbo_tbl_axi       PARAM word 2 (PARAM3), refused with ORDER above 4
lbo_code_store    o_bank_param3 per bank, cleared by reset, visible at all
                  times
lbo_ingress       the kind bits of the header, SB of a soft bank, the soft
                  bytes turned into s and mu, the packet length PB of the
                  bound bank for the collision rule
lbo_job_seq,      s, mu, the flips and the soft bit per slot, the flips
lbo_slot_rec      written with the hard decision, s xor flips to the OSD
                  engine, four flipped columns in the record
lbo_bp_engine,    mu at the state start, the flip at the end of each check
lbo_cnp           pass, convergence with the flip
lbo_osd_engine,   the exhaustive sweep beside OSD-CS, four flipped columns,
lbo_osd_cs        a 12-bit scored count
lbo_egress        flip beats, PB, the H.e check against s with the flips,
                  the 1.3 header layout
lbo_regs          VERSION 1.3
================= ==========================================================

Port contracts:

* The header TUSER is ``SYN_USER_W`` (18) bits wide, with the kind bits at
  ``SYN_KIND_SOFT`` and ``SYN_KIND_MAP``.
* lbo_ingress gives o_adm_mu (``M_MAX`` x ``MU_W``) and o_adm_soft with
  o_adm_valid. o_adm_syndrome is s for a soft frame. o_adm_mu is 63 on every
  check of a hard frame and on checks at or above M, and o_adm_syndrome bits
  at or above M are 0 as before. It takes i_bank_param3.
* lbo_job_seq keeps mu and the flips per slot and drives o_bp_mu, the mu of
  the slot that holds the BP engine, stable from the engine's i_start until
  the engine is free, like o_bp_syndrome. It takes i_bp_flips with i_bp_hd_wr
  and writes them into the record with the hard decision, under the same tag
  and cutoff rule. The record's flips are cleared at admission.
  o_osd_syndrome is the record's syndrome xor its flips, so the OSD engine
  sees s' and needs no change for soft jobs. The record's soft bit is the
  bound bank's SOFT, copied at admission.
* lbo_bp_engine takes i_mu and i_param3 for the whole job and gives o_flips,
  ``f_(k+1)``, with o_hd_wr at V_k. o_flips bits at or above M are 0. A hard
  job (SOFT clear) gets mu = 63 from the ingress, so a lane can run the soft
  rule for every job and never flips it, but the lanes gate the flip with SOFT
  as well. Each lane keeps the flip of its last check pass for the next
  convergence decision, and clears it at i_start.
* lbo_osd_engine takes i_param3, sampled at i_start. o_best_flip_valid and
  o_best_flip_col carry ``FLIPS_MAX`` (4) columns at release 1.3 (16 from
  release 1.4), and o_best_scored
  ``SCORED_W`` (12) bits. For an empty exhaustive sweep o_best_wr,
  o_best_complete and o_done come at E0 + 13 with OSD-0 and scored 1, and the
  engine is free from E0 + 14.
* lbo_egress takes the flips and the soft bit from the record, sends FB flip
  beats after the data beats, and checks each row's parity xor its flip
  against s. The gather sets every valid flipped column of the four.

The exhaustive sweep follows the OSD-CS pipeline: group x is issued in the
cycle OSD-CS would issue it and merged at ``E0 + 13 + x``. lbo_cs_gen holds
the colexicographic lists over 16 as a table of 315 rows of eight index sets,
fixed at elaboration, and reads row ``base_k + y`` in the issue cycle, where
OSD-CS reads the column store. The wait cycle turns each lane's set into a
16-bit one-hot mask of buffer positions. In the select stage each row's mask
bit is the parity of that set under the row's 16 lambda-buffer bits. OSD-CS
pairs go through the same network, which replaces the two 16-to-1 column
multiplexers of release 1.2. The weight of up to four columns is summed over
the select stage and the first evaluator stage. lbo_cs_lookup holds the
generator, the pair table and the per-lane lookup, and registers each lane's
positions, set, limit and cluster class for the select stage.

A lane carries its buffer positions down the pipeline, and only the four pair
winners of the group minimum turn them into original column indices, beside
the compares and off their path.

Layered schedule
----------------

A layered bank adds no RAM and no cycle to BP. PARAM4
(``lbo_pkg::bank_param4_t``) reaches the BP engine from the code store like
PARAM3, and every other unit ignores it.

================= ==========================================================
unit              change
================= ==========================================================
lbo_tbl_axi       PARAM word 3 (PARAM4), refused when a boundary decreases,
                  and PARAM3 refused with CLUSTER and OSD_E both set
lbo_code_store    o_bank_param4 per bank, cleared by reset with PARAM2 and
                  PARAM3
lbo_bp_router     layer count and the check range of each pass (o_check_lo,
                  o_check_hi)
lbo_cnp           INDEX parameter, state, messages and flip kept outside the
                  range, zero messages at the start of a job
lbo_bp_engine     i_param4, LAYERS and the boundaries to the router, the
                  range to every lane
lbo_top           PARAM4 of the bound bank to the BP engine
================= ==========================================================

* lbo_tbl_axi checks PARAM3 and PARAM4 on their beat. A PARAM3 word with
  bits 1 and 2 both set, or a PARAM4 word with ``B(g+1) < Bg`` for any g from
  1 to 6, is not written, and the burst answers SLVERR. All seven boundaries
  are checked whatever LAYERS is.
* o_bank_param4 holds ``B_g`` in entry g - 1. A bank never holds a PARAM4 with
  a decreasing boundary or a PARAM3 with both CLUSTER and OSD_E (assertions
  a_param4_reset, a_param4_order, a_param3_modes).
* lbo_bp_engine takes i_param4 and LAYERS of i_param3 for the whole job, like
  i_mu. The router samples LAYERS at i_start and reads the boundaries live,
  because the job's bank stays locked.
* The router's layer counter is cleared at i_start and steps at the decision
  cycle of every variable pass, where alpha of the next pass is loaded, and
  wraps at G - 1. The range [lo, hi) of the layer is registered with it as
  o_check_lo (9 bits) and o_check_hi (10 bits, 512 for the last layer). The
  range of pass 0 is loaded at i_start, so it holds from S + 1, the begin of
  check pass 0. The range of pass k + 1 is loaded at the end of cycle L + 6 of
  variable pass k and holds through the whole of check pass k + 1. With
  LAYERS = 0 the range is [0, 512) in every pass.
* Every lane compares its INDEX with the range, two compares against a
  constant, and is active in the pass when ``lo <= INDEX < hi``.

Lane behaviour in check pass k:

============ ================================= ================================
step         active lane                       other lane
============ ================================= ================================
begin        old state taken from the current  old state taken (equal to the
             one, state starts at 63 or mu,    current one), state kept, parity
             parity cleared                    cleared
begin, pass  as above, old message forced to 0 state set to min1 = min2 = 0, so
0                                              every message is 0
update       min1, min2, idx, signs, parity    parity only
finish       scaled with alpha_k, sign xor s   nothing
flip load    flip taken (soft lane)            flip kept
convergence  o_ok from its parity and flip     same
============ ================================= ================================

In variable pass k every lane sends the messages of its current state. The
first active pass of a lane at pass g > 0 subtracts the message of the zero
state that was copied into its old state, so it subtracts 0. Pass 0 still
updates straight from the network output and forces the old message to 0, as
in release 1.3. The lanes of layer I mod G still build a state and a flip in
check pass I, which are never sent, as every lane does when flooding. The
path from i_direct to o_ok and the convergence tree are unchanged, because
the range reaches only the state enables and the begin values.

Cluster-local OSD
-----------------

Cluster-local OSD adds the labeller lbo_cluster_label beside the elimination
and the cluster bests lbo_cluster_best inside the sweep. It adds no RAM. The
labelling ends before E0, and the merges of a cluster bank come two cycles
after those of OSD-CS.

Labeller
~~~~~~~~

The elimination gives o_in_span, a register that is high once the syndrome
column has no one outside the pivot rows of the retired columns. Both operands
are taken outside the pivot loop, the pivot rows from the registered retire
outputs, so the loop carries no new load. With t0 the cycle of the first step
(``E0 - N' - 19``), column j steps in t0 + j and retires in t0 + j + 1, and in
t0 + j + 2 o_in_span tells whether k* <= j.

============ =============================================================
cycle        region column j
============ =============================================================
t0 + j + 1   column j retires, its pivot bit is taken
t0 + j + 2   slot of column j, the read is issued when o_in_span is low
t0 + j + 3   dense read of perm[j] on the engine's read port
t0 + j + 5   read data and flags at the port, flags gathered
t0 + j + 6   column in shift_col_r, the ids it touches formed
t0 + j + 7   id decision for column j
t0 + j + 8   check ids and non-pivot ids take column j and its merges
============ =============================================================

The labeller reads column j a cycle after the span flag has ruled on it, so it
never applies a column at or past k*. The loop only remaps an 8-bit id set.
The check state (a live bit and a 3-bit id per check) lags the loop by two
columns. In t0 + j + 6 the ids of the live checks that column j touches are
ORed into an 8-bit set, the merge of column j - 2 is applied to that set, and
the target of column j - 2 is added when the two columns share a check. In
t0 + j + 7 the loop applies the merge of column j - 1 the same way, adds its
target when columns j - 1 and j share a check, and picks the id: the smallest
touched id, else the smallest free id, else 7. Merged ids go back to the free
set at the end of that cycle. The loop registers have separate copies for the
fan-out to the 256 checks and the N_OSD non-pivot entries, kept apart so that
synthesis does not merge them.

Each region non-pivot gets an entry in sorted non-pivot order, written with
the target of its column in t0 + j + 8 and remapped by every later merge. The
entries' count is K*. o_done rises in t0 + k* + 9, at most E0 - 10, and the
last label flag is in by E0 - 14 (assertion a_label_before_e0). After an abort
the labeller issues no read and no o_done, because the column stepped in the
cycle before the abort still retires in the abort cycle and has its slot in
the next, and the bank may be written from then on. The column stepped in the
abort cycle never retires, so no later slot follows (assertion
a_no_slot_after_halt).

Read-port sharing. The loader issues its N_OSD reads in the load phase and the
labeller issues only during elimination, so they never meet. A label read
loads the loader's address, use-mask and keep registers through the same
permutation lookup, with an enable flop of its own, and the column comes back
through shift_col_r while the elimination's shift strobe stays with the load.
On an inconsistent syndrome k* is never found and the labeller reads every
column, and the engine drops those flags at E0.

OSD engine on a cluster bank:

* i_cluster_mode of the sweep is CLUSTER sampled at i_start, and i_cluster_ok
  is i_cluster_mode with the labelling done and no UE on a label read.
  i_region_np and i_np_cluster come from the labeller. All four are valid from
  E0 and hold until the next i_start.
* The label flags join the load's at E0, the load's first.
* A UE in the load acts as before (o_mem_ev, no o_osd0_wr, o_done at E0). A UE
  in the label reads alone gives o_osd0_wr at E0, o_mem_ev at E0 with the UE,
  no o_done, and i_cluster_ok low, so the sweep runs as OSD-CS. The sequencer
  then sets the memory flag, reports once through the UE mark, and keeps the
  slot in its OSD phase with the engine held (assertion a_label_ue_keeps).
* With CLUSTER clear the labeller issues no read and keeps no flag, and the
  engine's ports are as in release 1.3 in every cycle.

Cluster bests
~~~~~~~~~~~~~

The sweep runs the OSD-CS groups and keeps the OSD-CS best as before. Beside
it lbo_cluster_best keeps a best per cluster id and forms their combination,
and the record is written once both results of a group are known.

================ ============================ ===============================
port             width                        meaning
================ ============================ ===============================
i_cluster_mode   1                            the bound bank has CLUSTER set
i_cluster_ok     1                            the labelling ended with no UE
i_region_np      ``OSD_CNT_W``                K*
i_np_cluster     ``N_OSD`` x ``CLUSTER_ID_W`` final cluster id of non-pivot
                                              a, valid for a < K*
================ ============================ ===============================

* With i_cluster_mode clear every output of lbo_osd_cs is as in release 1.3,
  cycle for cycle, and o_best_flip_valid is packed from slot 0 up.
* With i_cluster_mode set, o_best_wr comes at E0 + 15 + x for group x,
  o_best_complete and o_done with the last merge, and the engine is free from
  E0 + 15 + G. A column-store UE of group x acts at E0 + 15 + x with no
  o_best_wr, and the record keeps the write of group x - 1.
* Each record write carries the combination when i_cluster_ok was set and its
  cost is strictly below the OSD-CS best's, else the OSD-CS best.
  o_best_scored is the OSD-CS count. Cluster t's columns sit in slots 2t and
  2t + 1, so o_best_flip_valid is not packed then.

Pipeline, with C = E0 + 11 + x the cycle in which group x is in the cost
stage:

* E0 + 4 + x, in lbo_cs_lookup beside the pair lookup: each lane is
  classified. A weight-1 lane of non-pivot a counts when a < K*, with id
  i_np_cluster[a]. A pair (a, b) counts when b < K* and both ids are equal.
  The count bit and the id travel in the lane tag.
* C + 1: every lane compares its cost with every other lane (28 comparators),
  and a lane wins its cluster when it beats every counting lane of the same
  id, a lower lane keeping a tie. The one-hot winners are registered with a
  copy of the lane costs, masks and flipped columns.
* C + 2: each cluster takes its winner when the winner's cost change is
  strictly below its own. This update is the only loop. The bests are cleared
  from a local flop one cycle after i_start.
* C + 3: the combination is registered, the sum of the eight cost changes,
  sol0 XOR the eight masks and the 16 columns. The masks of different
  clusters lie on disjoint pivot rows, so the XOR is exact (assertion
  a_disjoint_vectors). C + 2 is also the OSD-CS merge cycle, where the OSD-CS
  best moves as in release 1.3.
* C + 4 = E0 + 15 + x: the combination's cost was compared with the OSD-CS
  best in the cycle before, and the merge drives the record from flops.

The egress matches each of the 16 flipped columns against the gathered beat
once, decodes it to one of 64 bits, and ORs 16 decodes into each bit. No
egress cycle changed.

Memory protection
-----------------

lbo_ecc_enc, lbo_ecc_dec and lbo_ram_ecc carry the specification's code. The
encoder sits with each writer, the decoder in the wrapper at the read port.

================= ==========================================================
unit              job
================= ==========================================================
lbo_ecc_enc       check bits of a word, per chunk, combinational
                  (parameters WIDTH, CHUNK_W)
lbo_ecc_dec       one chunk: syndrome, corrected data, CE, UE and the bit,
                  combinational (parameter DATA_W up to 64)
lbo_ram_ecc       lbo_ram_1p with the check bits as extra width, injection
                  flips on the write, the decode stage on the read
================= ==========================================================

lbo_ecc_enc takes i_data and gives o_check, 8 bits per chunk with chunk j at
bits 8j upward. lbo_ecc_dec takes i_data and i_check and gives o_data,
o_syndrome, o_ce, o_ue and o_bit (the codeword bit of a CE, else 0). The
parity-check matrix is ``lbo_pkg::ECC_H``, one 8-bit column per codeword bit.

lbo_ram_ecc (parameters DEPTH, WIDTH, CHUNK_W, with
``CHUNKS = ceil(WIDTH / CHUNK_W)``):

* A write stores i_wdata with i_wcheck (8 bits per chunk, from lbo_ecc_enc of
  the writer). With i_flip_en it flips codeword bits i_flip_bit0 and, with
  i_flip_two, i_flip_bit1 of chunk i_flip_chunk, by the specification's
  numbering. Padding bits and numbers above 71 flip nothing.
* A read in cycle t gives the corrected word on o_rdata from t + 2, held until
  the data of the next read. The RAM output is decoded and registered in
  t + 1, so every RAM read of the block has a latency of two cycles.
* i_use comes with the read and marks the chunks that count. o_flag is valid
  in t + 2 only and is zero in every other cycle. It gives the read address
  and, for the lowest counted chunk with a CE and the lowest with a UE, the
  chunk and (CE) the bit.

Each reader sends its use mask and takes the flags two cycles after the read,
with the data:

================= =============================== ===========================
port group        use mask                        flags
================= =============================== ===========================
schedule          i_sched_rd_use, one bit, slot   o_sched_rd_flag, chunk is
                  below L; the code store adds    the table word of the slot
                  the fixed tail                  (0 to SCHED_SLOT_WORDS - 1)
dense             i_dense_rd_use, DENSE_UNIT      o_dense_rd_flag, address is
                  bits                            the column
adjacency         i_adj_rd_use, eight bits, one   o_adj_rd_flag, chunk is the
                  per column                      column in the word
column store      inside lbo_osd0                 inside the OSD engine
================= =============================== ===========================

The writers and the injection:

* lbo_tbl_axi encodes every assembled unit (o_wr_check, 8 bits per table
  word, over the bits the RAM stores). lbo_code_store applies a pending
  injection (i_inject from lbo_regs) to the first stored write it selects and
  pulses o_inject_used in the next cycle, from a flop.
* lbo_osd0 encodes the packed column-store word and applies an injection for
  the column store the same way, through the OSD engine's i_inject and
  o_inject_used.
* Both used pulses come a cycle after the write, so that the read requests
  and i_inject of a unit reach no output port of it. In the cycle of the
  pulse lbo_regs drives o_inject with ARM at 0 and reads MEM_INJECT back with
  ARM 0 and DONE 1, and at its end it clears its ARM flop and sets DONE. The
  writers and software therefore see the disarm exactly when the
  specification places it, at the end of the cycle of the injected write.
* A pulse is ignored when a new arm took effect in the cycle of the injected
  write, because it belongs to the old arm. A new arm that takes effect in the
  cycle of the pulse wins over it.

Acts and reports:

* The BP engine gathers the flags of each pass (the first CE and first UE, by
  read order) and pulses o_mem_ev with o_mem_flag and o_tag at the pass end
  (C_k or V_k) when either is set. With a UE it drives no o_conv, o_hd_wr or
  o_done in that cycle and is free from the next.
* The OSD engine pulses o_mem_ev with o_mem_ram and o_mem_flag at E0 for the
  load, and at each merge for the group's column-store read. With a UE at E0
  it drives o_done without o_osd0_wr. With a UE at a merge it drives o_done
  without o_best_wr.
* The egress pulses o_mem_ev with o_mem_slot and o_mem_flag at E, the end of
  a check, and with a UE gives no o_ev_he_error or o_ev_he_fallback. It sets
  header bit 21 from the record's mem_error.
* lbo_job_seq takes the engine acts under the tag and cutoff rules of every
  record write and the egress acts for the released slot, keeps the CE and UE
  marks per slot and RAM, sets mem_error in the record on an engine UE, sends
  no handover for a job stopped in BP, and gives lbo_regs one mem_report_t per
  slot a cycle and one record lane per slot (a flush or a memory error).
* lbo_regs counts MEM_CE and MEM_UE, loads the captures (slot 0 first) and
  raises MEM_CE and MEM_UE in IRQ_STATUS, all through the report register of
  lbo_mem_regs.

lbo_mem_regs holds the memory-error state of the register block: the report
register, the CE and UE captures and the injection register. lbo_regs decodes
the writes into the clear and write strobes below, and its read multiplexer
takes the five words of the unit as they are. A report of cycle t is counted,
captured and raised in IRQ_STATUS at the end of t + 1.

================== ============================ ==============================
port               width                        meaning
================== ============================ ==============================
i_mem_report       ``SLOTS`` x ``mem_report_t`` report of each slot
i_ce_clear         1                            MEM_CE_INFO written with VALID
                                                set
i_ue_clear         1                            MEM_UE_INFO written with VALID
                                                set
i_inject_wr        1                            MEM_INJECT written
i_wr_data          ``CTL_DATA_W``               write data of the register
                                                block
i_inject_used      1                            injection applied to the
                                                write in the cycle before
o_ce_valid         ``SLOTS``                    registered report counts a CE
o_ue_valid         ``SLOTS``                    registered report counts a UE
o_read_ce_info     ``CTL_DATA_W``               MEM_CE_INFO read word
o_read_ce_addr     ``CTL_DATA_W``               MEM_CE_ADDR read word
o_read_ue_info     ``CTL_DATA_W``               MEM_UE_INFO read word
o_read_ue_addr     ``CTL_DATA_W``               MEM_UE_ADDR read word
o_read_inject      ``CTL_DATA_W``               MEM_INJECT read word, ARM
                                                masked in the cycle of
                                                i_inject_used
o_inject           ``mem_inject_t``             injection to the writers
================== ============================ ==============================

lbo_ram_1p places a word that overhangs its last full macro slice by at most
32 bits (the check bits, mostly) apart from the slices: in flops when that
array is at most 1,024 bits, else in fakeram7_256x32. A RAM deeper than its
macro is stacked in depth, with the stack of a read registered for the output
select. The decode stage reads the macros directly (the wrapper's hold
register is off), because its own register holds the word. The RAMs of the
three builds are placed as follows (code store RAMs per bank):

================= ============== =========== ==================================
RAM               build          word        placement
================= ============== =========== ==================================
schedule sub-RAM  small, layout  64 x 288    fakeram7_64x256, fakeram7_256x32
schedule sub-RAM  full           96 x 288    fakeram7_256x256, fakeram7_256x32
dense image       small          128 x 40    fakeram7_128x64
dense image       layout         128 x 72    fakeram7_128x64, 8 bits in flops
dense image       full           4,096 x 288 16 fakeram7_256x256, 16
                                             fakeram7_256x32
column adjacency  small, layout  16 x 544    two fakeram7_64x256, 32 bits in
                                             flops
column adjacency  full           512 x 544   four fakeram7_256x256, two
                                             fakeram7_256x32
column store      small          8 x 424     flops
column store      layout         16 x 712    three fakeram7_64x256
column store      full           64 x 2488   ten fakeram7_64x256
================= ============== =========== ==================================

The schedule has two sub-RAMs in the small and layout builds and 13 in the
full build, and the column store has one instance. The layout build so has 17
macros, as in release 1.4, and the small build 14. The full build has 138: the
code store's 128 (66 fakeram7_256x256 and 62 fakeram7_256x32) and the column
store's ten.

Window banks
------------

Window banks add one register vector, the carry K, and one flag, the chain.
No phase formula of a non-window job changes, and no RAM is added.

================= ============================================================
unit              change
================= ============================================================
lbo_tbl_axi       PARAM word 4 (PARAM5) range-checked, PARAM3 refused with
                  SOFT and WINDOW both set
lbo_code_store    o_bank_param5 per bank, NC = N_MAX and SH = 0 after reset
lbo_ingress       START at the header beat, the START kind check, the chain
                  flag and reason 14
lbo_job_seq,      window, START, wait and taken bits per slot, K in lbo_carry,
lbo_slot_rec,     the take, the BP grant held until the take, the chain
lbo_carry         break of a voided check
lbo_egress        packets of NC' columns, H e_C beside H e, the carry update
                  and void at E, the memory bit ORed in at the header commit
lbo_regs          REJECTED14, VERSION 2.0
================= ============================================================

The units meet on these signals:

==================== ============== ============================================
signal               from, to       meaning
==================== ============== ============================================
bank_param5          code store,    NC and SH of each bank
                     ingress,
                     sequencer,
                     egress
adm_window,          ingress,       with adm_valid in A: the job's bank has
adm_start            sequencer      WINDOW set, and its frame has START
chain_break          sequencer,     pulse in E of a window job whose check a
                     ingress        UE voided, when the other slot holds no
                                    START job
carry_valid,         egress,        pulse in E of a window job's check that is
carry_he,            sequencer      not void, with H e_C over columns below
carry_slot                          NC' (rows below M)
carry_void           egress,        pulse in E of a window job's voided check
                     sequencer
==================== ============== ============================================

Chain flag. The ingress keeps chain_r. It is set in A by the admission of a
START frame and cleared by a rejection of a frame bound to a window bank, by
the flush cycle (i_flush) and by chain_break. An admission wins over a break
in the same cycle. Reason 14 is decided in A after the collision test, from
chain_r and i_flush of A, so a flush in A rejects a window frame without
START.

Take. With two slots the predecessor of a window job, when it is pending,
is the job in the other slot. A job admitted into slot x waits when the
other slot is busy in A with a window job that is not flushed in A, and
otherwise takes K in A, with the admission syndrome masked to the rows below
M and XORed with K on the way into s and s xor f. A waiting job takes K in
the cycle after the other slot's free pulse (E_P + 1). The taken bit is set
by the take, so the BP grant and the check start, which both wait for it,
come at T_K + 1 at the earliest. A START job loads raw and clears K instead.
A flush clears the wait.

Carry. lbo_carry holds K and a void bit. At carry_valid it loads
``(K xor carry_he) >> SH'`` with the rows from M - SH' up cleared, for M and
SH' of the slot's bank. carry_void and a START take clear K, and carry_void
sets the void bit, which any later write of K clears. A window job without
START that takes K while the void bit is set sets its mem_error. Its header
carries the bit when the egress commits the header after that cycle, because
the egress ORs the live mem_error of the record into header bit 20 at the
commit. No other write of mem_error comes after the cutoff, so the OR changes
no other header.

The RTL follows this contract as below.

* Each slot record keeps window, start, wait and taken bits. A job that does
  not wait, and every job on a plain bank, is taken at admission, so the
  grant and the check wait for the taken bit with no case for plain jobs.
  The take XORs K, masked to the rows below M of the job's bank, into s and
  s xor f, or XORs 0 for a START job. BP has not started at T_K, so the
  flips are still 0.
* Two jobs can now wait for the BP engine together, a taken window job and a
  job admitted after it. The sequencer keeps the slot admitted first
  (older_r) and grants it first. An older job at its cutoff is granted but
  not started, so the younger one starts from the next cycle, when the older
  one no longer waits.
* lbo_carry keeps the rows below M and SH of each bank in flops a cycle
  behind the code store, as for N in the admission masks. The update is
  ``((K xor carry_he) & rows(M)) >> SH``, which is the rule of the
  specification because the mask comes first, so a shift by SH at or above M
  gives 0 as SH' would. The path from the K and carry_he flops through the
  256-bit shifter (nine stages at full size) into K is the deepest new path.
  It runs from flop to flop, because carry_he is the H e_C accumulator
  register and the shift and mask are kept per bank. The update's bank is a
  flop that follows the bank of carry_slot a cycle behind (the check holds
  its slot for at least seven cycles before carry_valid). A START take's
  clear is held in a flop that masks K and the void bit to zero from the next
  cycle, as a direct clear would, which keeps the flush off the K register.
* lbo_he_check holds the check queue, the check sequence and its datapath,
  split out of lbo_egress to keep both under 600 lines. The queue also keeps
  NC' of the job's bank. Each read decodes the rows of its eight columns once,
  and two XOR trees sum them, one over the corrected columns for H e and one
  over those below NC' for H e_C. The check start waits for the taken bit of
  the queued slot, and carry_valid or carry_void pulses at E for a window
  job, with carry_he the H e_C accumulator masked to the rows below M.
* The gather of a window job still fills the buffer with all ceil(N/64)
  words, because the check reads every column from it. NB and the columns
  of the last data beat are taken at the cutoff from NC', and the last data
  beat of a packet is ANDed with the kept column mask, which changes nothing
  for a plain job, whose columns at or above N are already 0.

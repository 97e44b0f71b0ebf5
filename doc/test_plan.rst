Lempa-BPOSD test plan
=====================

We verify the block at the top level against the C reference model, and test
the three hardest units on their own. Every expected value comes from the
model or from an independent implementation, never from the RTL.

Testbench
---------

The top-level testbench (dv/tb) drives every port through bus-functional
models: a syndrome source, a correction sink that can drop TREADY on chosen
time-base values, an AXI4-Lite master and an AXI4 table master, each with
optional random delays. One scoreboard watches every port through a monitor
interface. It keeps the reference model in step, frame by frame, over DPI and
checks on every packet:

* the release cycle against the model's and against capture time plus D. A
  header must leave in the cycle whose expected time (the previous cycle's time
  base plus one) is R, and a cycle after a step or after reset has none. On a
  time base without steps this is the cycle in which the time base equals R,
* in-order, exactly-once delivery of every admitted job ID,
* every header field, data word and flip beat,
* H.e xor f = s whenever the status says OSD ran or BP converged, with f the
  flips of a soft packet and 0 for a hard one,
* the chosen cost against the OSD-0 cost, recomputed by the testbench's own
  elimination for statuses 1 to 3,
* for statuses 0, 4 and 5, the correction and the flips against the hard
  decision and the flips of the model's BP trace at the iteration count of
  the header.

At the end of a test the error records, the counters and the interrupt are
read back and compared with the model. Concurrent assertions in the testbench
check the port rules (consecutive correction beats, stable AXI responses, known
outputs) and the reset rules of every port:

* every ready, every valid and o_irq are low from the second cycle of reset up
  to and including the first cycle after reset,
* the syndrome TREADY is high from the second cycle after reset.

The testbench also records the handshakes of the first reset cycle and the
cycle after reset in which each input channel (syndrome stream, control AW, W
and AR, table AW and W) first completes a handshake. The reset tests compare
these with the specification. The scoreboard ignores the first reset cycle,
because nothing a transfer starts there completes.

The scoreboard gives a step to the model in the step cycle, before a frame
decided in that cycle, and a software flush in the cycle its write is
accepted. The model flushes in the next cycle. A flush can change the verdict
on the last frame (a frame decided just before a step becomes late, a busy
frame can be admitted after a software flush), so the scoreboard takes that
verdict from the model again after every flush. A pending bank switch that a
step resolves is still pending for a header, a decision beat or a register
write in the step cycle and in its flush cycle. The model is given the time
base of every register write, so that a switch that retired with no frame
since is seen as retired. The scoreboard also keeps the bank field of each
header and the time base of the last AR handshake for the tests.

A test passes when it prints its PASS line and no check or assertion has
failed.

A test is one task in the test class, named on the command line. The lists
give a build, a test and a seed per line: dv/tests/tests.txt for the top
level and dv/tests/unit_tests.txt for the unit testbenches. Every top-level
test starts the DUT from a random state drawn from its seed. The simulator
runs both lists in ``make test``.

Top-level tests
---------------

==================== ================ =============================================
test                 builds           what it drives
==================== ================ =============================================
smoke                small, layout,   one frame per status code, each alone in the
                     full             block, and the ID and BUILD registers
random               small (6 seeds), 40 frames of mixed syndromes (errors of
                     layout, full     weight 1 to 6, random, zero, missing TLAST),
                                      random lag, beat gaps and D, with background
                                      table writes and register reads
reject_reasons       small            each rejection reason 1 to 7, rejections
                                      between admitted jobs, the record FIFO past
                                      16 records and its interrupt
overflow             small, layout    TREADY low on the header, the first data
                                      beat and the last beat, the overflow
                                      counter and interrupt
d_below_worst        small            cutoffs from 7 cycles after the decision beat
                                      to past OSD-0, the late threshold
                                      R - T_L of 15 and 16
zero_syndrome        small            zero syndromes with a full D, cut off around
                                      check pass 0, and two close together
redundant_checks     small            a code with rank below M, hard and
                                      inconsistent syndromes
flat_priors          small            a code whose priors are all equal
last_iteration       small            BP converging on check pass I, with cutoffs on
                                      C_I and C_I + 1
lambda_above_k       small            lambda 16 on a code with fewer non-pivot
                                      columns, complete and partial sweeps
close_jobs           small            pairs of hard frames 40, 300 and 8 cycles
                                      apart
cutoff_race          small, layout    cutoffs one cycle before, on and after
                                      convergence, handover, OSD-0, first merge and
                                      engine finish, and a cutoff on the handover
                                      with a second job waiting
time_step            small, layout    forward and backward time-base steps with
                                      jobs before and after their header, and a
                                      step in the cycle after a header
sw_flush             small            software flushes with two jobs in flight,
                                      with one job in its H.e check, and with none
bank_switch          small, layout    refused arms, an arm with a job in flight,
                                      locks while pending, frames just before and
                                      at B, the floor after retirement
table_errors         small, layout    every refused burst kind, a partial strobe,
                                      then decoding from the bank
reset_midtraffic     small (2 seeds), reset under traffic on every port, an access
                     layout           on every port in the first cycle after
                                      reset taken in the second, reset values
reset_held           small, layout    a transfer offered on every channel in the
                                      first cycle of reset and held through it:
                                      what its handshakes start gets no
                                      response, each held transfer is taken
                                      again in the second cycle after reset with
                                      one response
reset_mid_packet     small, layout    the first reset cycle on the header and on
                                      each data beat of a packet: that beat is
                                      presented and nothing follows it
smaller_code         small            a code smaller than the build
full_latency         full             32 iterations and lambda 16, the cutoff on
                                      and after the last merge, D = 3,072
rate_2048            small, layout,   one frame every 2,048 cycles with table
                     full             writes in progress, no rejection
registers            small            reset values, read-write, read-only and
                                      write-only registers, the lock bits, then a
                                      decode with the values written last
close_releases       small, layout    pairs of jobs released a few cycles apart,
                                      followers admitted as each slot frees, and
                                      runs of close pairs
step_before_release  small, layout    a step in the cycle before a header,
                                      forward and back, and a step that lands on
                                      R - 1
step_at_release      small, layout    a step in the header's cycle, forward and
                                      back
step_mid_packet      small, layout    a step on each data beat of a packet
step_at_cutoff       small, layout    a step one cycle before, on and after the
                                      cutoff
step_late_window     small            frames decided two cycles before a step,
                                      one cycle before it and in the step cycle
flush_at_release     small            software flushes whose flush cycle is the
                                      cycle before a header, the header's cycle
                                      and the cycle after
arm_expected_time    small            arms applied with B equal to the expected
                                      time of the applying cycle and one later,
                                      in a step cycle, in the flush cycle of a
                                      step and in the cycle after it
capture_carry        small, layout    frames captured just below a carry of the
                                      16-bit and 32-bit time parts and decided
                                      after it, admitted when young and
                                      rejected when older than D or 2^16 cycles
flush_eve            small (2 seeds), software flushes and steps whose flush cycle
                     layout           is just before a release or a cutoff
switch_resolve_eve   small (2 seeds)  a pending switch cancelled or completed in a
                                      flush cycle whose next cycle is its
                                      active-bank change or its retirement
arm_next_cycle       small (2 seeds)  arms with B one cycle after the applying
                                      cycle, D of 0 and 1, and B near a 32-bit
                                      boundary
ctl_write_order      small            register writes whose W comes 3 or 1
                                      cycles before AW, with it, and 1 or 3
                                      cycles after it, read back
switch_step_traffic  small (2 seeds)  a header and a DELAY write in a step cycle
                                      and its flush cycle while a switch is
                                      pending
sw_done_irq          small (2 seeds)  SW_DONE and o_irq around a retirement and a
                                      completion in a flush cycle, TIME_STEP of a
                                      step and REJECT of a rejection, each read
                                      in the first two cycles after the event
mem_single_double    small (2 seeds), a single and a double error in each RAM and
                     layout           both banks, one OSD job each
mem_sched_two_banks  small, layout    a double error in bank 0's schedule with a
                                      job on each bank in flight at I = 32
mem_dense_paths      small            a double error in the dense image, a job
                                      that converges, one that runs OSD, and both
                                      in flight
mem_cstore_groups    small, layout    column-store errors in group 0, in group 0
                                      merging at the cutoff, and in the last,
                                      partly used word (a live and a padded
                                      chunk)
mem_unused_chunks    small, full      errors in slots at and above L, in the
                                      unused tail of a slot (full), in dense
                                      padding, in dense columns at or above N
                                      and rows at or above M of a smaller code,
                                      and in both halves of its last adjacency
                                      word
mem_adj_check        small, layout    a double then a single adjacency error
                                      under the H.e check of every status kind
mem_inject_traffic   small            three rounds of an arm during background
                                      table bursts, each followed by decodes
                                      from the written bank
mem_inject_switch    small            an arm while a switch is pending, refused
                                      writes, and the first write after it
mem_cutoff_mark      small            cutoffs one cycle before, on and after the
                                      schedule, dense and column-store acts
mem_record_flood     small            a schedule double error at I = 32 over 40
                                      jobs, one record each, no FIFO overflow
mem_registers        small            MEM_INJECT fields, ARM and DONE, a CE
                                      capture, its clear and the interrupt
mem_same_cycle       small            a rejection admitted in the cycle of an
                                      act, acts of both slots in one cycle and
                                      a flush of one slot in the cycle of the
                                      other's act, each way round
mem_arm_on_write     small, layout    arms taking effect in the cycle of a
                                      column-store write, the cycle before it,
                                      and in the cycle an earlier arm is applied
mem_inject_rules     small, layout    a unit dropped for its strobes, a SCHED
                                      unit that misses the chunk, a bit number
                                      above 71
mem_reset            small            reset disarms and clears the reports, the
                                      RAM keeps its corrupted word
mem_first_event      small            two CEs and two UEs in one act, in the
                                      schedule and the dense image
mem_random           small (3 seeds), six rounds of random errors stored into the
                     layout           inactive bank (any word and chunk, one or
                                      two bits), a column-store arm in half of
                                      them, then ten frames with random
                                      syndromes, D and gaps on that bank
mixed                small (8 seeds), the frames, table writes and register reads
                     layout (3 seeds) of random, with time-base steps forward and
                                      back, software flushes, bank switches,
                                      TREADY low, resets and injected RAM errors
                                      at random times (see Mixed disturbances)
mem_same_bit         small, layout    one bit named twice in an injection into
                                      each RAM, which stores a single-bit error
mem_osd_wait         small            a dense UE, a dense CE and a column-store UE
                                      at merge 0 with the next job waiting for the
                                      OSD engine (I = 1)
mem_both_slots       small, layout    a dense CE of slot 0 at E0 and a schedule CE
                                      of slot 1 at C_0, aimed at one cycle with the
                                      capture cleared before it
mem_cstore_cut       small, full      cutoffs around the write of the first and
                                      last column-store word, the arm left for the
                                      next job
mem_adj_reuse        small            adjacency CEs at E with a job admitted into
                                      the freed slot around E + 1
mem_step_act         small            steps around a dense UE at E0 and across an
                                      H.e check that ends in an adjacency UE
mem_reset_inject     small            a one-cycle reset with an arm pending and a
                                      CE captured
mem_use_edges        small, layout,   double errors in the last counted and first
                     full             uncounted schedule word, dense chunk and
                                      adjacency column of the hgp code
mem_flush_act        small            software flushes around a dense UE at E0, the
                                      adjacency UE of a released job and the first
                                      column-store write
mem_inject_strobe    small            a refused burst, then a two-unit burst whose
                                      first unit has a bad strobe, armed for the
                                      schedule and the adjacency table
mem_inject_meet      small            an arm, an earlier arm, a re-arm and a
                                      disarm aimed at a column-store write
mem_both_ue          small, layout    an adjacency UE of slot 0 and a dense UE of
                                      slot 1 aimed at one cycle
cluster_cstore_first small            six random codes (N 40 to 64, M 6 to 16,
                                      I = 1) on cluster banks, ten jobs each, each
                                      armed for a double error in column-store
                                      word 0, mostly with syndromes that improve
                                      a cluster at the merge of group 0 of a
                                      region with two clusters or more
cluster_cstore_later small            three random codes on cluster banks, eight
                                      jobs each, armed between the writes of
                                      words x - 1 and x of the elimination for a
                                      random x from 1, so the sweep stops at
                                      group x
cstore_cl_many       small            the hand case cl_many on a cluster bank, 80
                                      jobs with syndromes of random errors of
                                      weight 1 to 8, each armed for a double
                                      error in chunk 0 of column-store word 0,
                                      mostly on rows of entry 0 at either end of
                                      the entry. The first job has syndrome
                                      0x28a0615d, whose merge of group 0 improves
                                      two clusters, and bits 21 and 36
cstore_cl_sixteen    small            the same on cl_sixteen, without the fixed
                                      first job
stop_write_cut       small, layout,   three random codes (N 40 to 64, M 8 to 16,
                     full             I = 1, lambda 4), each with MEM_INJECT
                                      0x021C100D (column store, chunk 0, bits 2
                                      and 7) armed and job A cut off two cycles
                                      before the write of word 0, then job B
                                      with the same syndrome and a full D
stop_write_flush     small, layout,   the same with a software flush whose flush
                     full             cycle is there
stop_write_step      small, layout,   the same with a step whose flush cycle is
                     full             there, forward and back
stop_sweep_cut       small, layout,   the cutoff from four cycles before to one
                     full             after the write of word 0, of a later full
                                      word and of the only word of a code with
                                      fewer than eight non-pivot columns
stop_sweep_flush     small, layout,   the same with software flushes
                     full
stop_sweep_step      small, layout,   the same with steps, forward and back in
                     full             turn
erase_map            small, layout,   maps of no column, every column, one column
                     full             and random sets on an ERASE bank, errors
                                      inside and around them, cutoffs in BP, OSD
                                      and the sweep, and maps with bits at or
                                      above N on the hgp code
erase_zero_map       small            an all-zero map on an ERASE bank against the
                                      same syndromes on a plain bank with the same
                                      code, then cutoffs below the worst case
erase_llr            small            ERASE_LLR of -128, 0 and 127, and equal to
                                      the prior of an erased column
erase_iter0          small, layout    ERASE_LLR of -100 against positive priors:
                                      convergence at check pass 0, cutoffs before
                                      C_0 alone and after waiting for the BP
                                      engine, and a schedule UE at C_0
erase_framing        small            no map to an ERASE bank, a map to a plain
                                      bank, TLAST early and missing around a map,
                                      frames of the bank's length whose MAP_FRAME
                                      bit differs from ERASE, and busy, late and
                                      future map frames
erase_switch         small, layout    switches from an ERASE bank to a plain bank
                                      and back, with frames captured at B - 12
                                      and B in flight together
erase_prior_reload   small            ten map frames with ERASE_LLR of -30 that
                                      run past check pass 0
rate_2048_erase      small, layout,   rate_2048 with a map on every frame
                     full
full_latency_erase   full             full_latency with 24 erased columns
alpha_constant       small, layout    a table holding the PARAM alpha on bank 0
                                      against the PARAM alpha on bank 1 (same
                                      code), complete and cut off
alpha_schedule       small, layout,   five tables that change every pass (0 and 16
                     full             alternating both ways, a ramp, 16, 0, 14
                                      repeating, random), six frames each
alpha_last_iteration small            BP converging on check pass I with a random
                                      table of 6 to 16, cutoffs on C_I and C_I + 1
alpha_table_errors   small            refused ALPHA units and bursts, PARAM with
                                      PARAM2, writes to the active bank and while
                                      a switch is pending, then decodes
params2_reset        small, layout    reset in the erasure beats of a frame,
                                      PARAM2 clear and ALPHA kept after reset,
                                      PARAM2 written in the first cycle after
                                      reset, a one-cycle reset in check pass 1 of
                                      an ASCHED job
long_frames          small, layout    frames of 1 to SYN_BEATS_MAX +
                                      ERASE_BEATS_MAX + 4 data beats while
                                      disabled and to a bank that is not valid,
                                      frames to an ERASE bank 1 to 4 beats past
                                      their last, each followed by a map frame
mem_sched_upset      small, layout    single and double flips of a stored
                                      schedule bit through the RAM model, acting
                                      at check passes 1 and 2, at variable
                                      passes 0 and 1, one cycle after a read, and
                                      at C_0 of the next job
pair_first_column    small            weight-2 pairs on the first non-pivot
                                      column, with more than 16 non-pivot columns
param_alpha_range    small            PARAM words with alpha 17, 24 and 31, each
                                      refused, then a decode on the bank as loaded
alpha_late_passes    small            32 iterations with the top ALPHA word
                                      rewritten each round, cut off at check pass
                                      I and decoded in full
soft_frames          small, layout,   soft values all 0, reliabilities of 0 and 1
                     full             beside a data error, reliability 63 from
                                      values of 63, of 64 to 128 and of -128
                                      against the same syndrome on a hard bank,
                                      random values with -128 on a check, cutoffs
                                      in BP, at OSD-0 and in the sweep, then the
                                      padded code with measurement errors on
                                      checks that have no edge
soft_flip_converge   small, layout,   three soft frames that converge at a check
                     full             pass k >= 1 only through a flip (the same
                                      signs at reliability 63 do not converge),
                                      complete, cut off on C_k and one cycle
                                      after it
soft_cutoff          small, layout,   cutoffs on the end of variable passes 0, 1
                     full             and I / 2 and one cycle after each, one
                                      inside check pass 1, then double schedule
                                      upsets acting at the end of check pass 2
                                      and of variable pass 1, each followed by a
                                      job that sees the upset at C_0
frame_kind           small, layout,   every kind of frame to every kind of bank,
                     full             at its own length and, with forced kind
                                      bits, at the bank's length, on surface3
                                      (M = 6) and on the padded code, and the
                                      hard frame 0x03 to a soft bank
soft_switch          small, layout,   switches from a soft bank to a hard bank and
                     full             back, with frames captured at B - 20 and B
                                      in flight together
rate_2048_soft       small, layout,   rate_2048 with soft frames
                     full
full_latency_soft    full             full_latency with soft frames, then with
                                      ERASE, ASCHED and 24 erased columns
soft_erase_alpha     small, layout,   14 soft frames with random maps on a bank
                     full             with ERASE, a random ERASE_LLR and a random
                                      schedule, then cutoffs after a new
                                      ERASE_LLR and schedule
soft_reset           small, layout    a reset inside the soft beats of a frame,
                                      then a hard frame accepted and a soft frame
                                      refused by bank 1, whose PARAM3 reset
                                      cleared, and a soft job once it is written
osde_orders          small, layout,   ORDER 0 to 4 in turn, each written into
                     full             the inactive bank: three complete sweeps,
                                      a cutoff on the first merge and one a cycle
                                      after it
osde_short           small, layout,   ORDER 0, and lambda 0 at ORDER 4: cutoffs
                     full             on E0 + 13 and E0 + 14, and a second job
                                      whose handover is aimed at E0 + 13, 14 and
                                      15, cut off on and after its own OSD-0.
                                      On the small build also lambda 16 on tiny
                                      (lambda' 13), complete and cut inside each
                                      weight, each followed by a second job
osde_ties            small, layout,   winners of weight 0 to 4 that a later
                     full             candidate of equal cost follows, found
                                      with the model's probe, and on the small
                                      build the same on qc32_flat
osde_wide_winner     small, layout,   a weight-3 winner at ORDER 3 and weight-3
                     full             and weight-4 winners at ORDER 4: complete,
                                      cut off on the merge of the winner's group
                                      and one cycle after it
osde_cutoff          small, layout,   cutoffs after the last merge of the
                     full             weight before, after the first, middle,
                                      next-to-last and last merge of weight 3
                                      and of weight 4, and at ORDER 3 on and
                                      after the last merge
param3_errors        small, layout,   PARAM3 with ORDER 5, 6 and 7 (OSD_E set
                     full             or clear, SOFT set), a PARAM burst whose
                                      PARAM3 unit is refused, PARAM3 to the
                                      active bank, then decodes on the bank
osde_switch          small, layout,   four switches between an ORDER 4 bank and
                     full             an OSD-CS bank, a job of each in flight
full_latency_osde    full             full_latency at ORDER 4, hard and with
                                      SOFT set
rate_2048_osde       full             rate_2048 at ORDER 4, hard frames, then
                                      soft frames on the other bank
osde_lambdas         small, layout,   lambda 1, 2, 3, 5, 6, 7, 9, 11, 13 and 16
                     full             at ORDER 4 (1, 3, 7 and 13 on the full
                                      build), complete and cut off on and after
                                      the last merge of each weight
osde_soft            small, layout,   soft frames with up to two measurement
                     full             errors at ORDER 4 down to 0, complete and
                                      cut off after the middle group
osde_erase           small, layout,   map frames on ERASE banks at ORDER 4, with
                     full             ERASE_LLR of 0 and of -20, complete and
                                      cut off inside weights 3 and 4
layered_basic        small, layout,   G from 2 to 8 with random and even
                     full             boundaries, six frames each, and the
                                      generator's g2 and g4 folders
layered_empty        small, layout,   empty layers inside and from M, layers 2 to
                     full             7 at or above M, a layer from check 511, and
                                      LAYERS set with PARAM4 at reset
layered_last_pass    small, layout,   convergence on pass I with G = 3, I no
                     full             multiple of G, cut on C_I and a cycle after
layered_cutoff       small, layout,   cutoffs inside variable passes 0, 1, I/2 and
                     full             I - 1, on V_k and on V_k + 1, and inside
                                      check pass 2
layered_soft         small, layout,   soft frames on layered banks, flips of the
                     full             last pass, complete and cut off
layered_erase        small, layout,   map frames on a layered ERASE bank
                     full
layered_alpha        small, layout,   ASCHED with entry k at pass k, against
                     full             ALPHA read by sweep
layered_switch       small, layout,   four switches between a flooding and a
                     full             layered bank with a job of each in flight
param4_errors        small, layout,   decreasing boundaries, CLUSTER with OSD_E,
                     full             a PARAM burst with both refused, reset of
                                      PARAM3 and PARAM4, a PARAM4 write in the
                                      first cycle after reset
rate_2048_layered    small, layout,   rate_2048 on a bank with G = 8
                     full
full_latency_layered full             full_latency at I = 32, G = 8, lambda 16
cluster_two          small, layout,   two chains that each need two flips, whose
                     full             combination beats every single candidate,
                                      one chain alone, two triangles at lambda 1
cluster_many         small, layout,   eleven components (three join cluster 7),
                     full             eight clusters of two flips (16 flipped
                                      columns), merges that free ids before a
                                      new component, a freed id taken by the
                                      next column while seven are live
cluster_merge        small, layout,   a later region column merging two labelled
                     full             clusters
cluster_past_kstar   small, layout,   the review's U2 columns at lambda 1
                     full
cluster_split_pairs  small, layout,   pairs across clusters below both clusters'
                     full             bests, a pair with a column past the region
cluster_vs_cs        small, layout,   the review's U4 columns
                     full
cluster_ties         small, layout,   equal flips of one cluster in one group and
                     full             in two groups, a combination that ties with
                                      a flip past the region
cluster_cutoff       small, layout,   cutoffs on and after merges whose result
                     full             moves between the combination and the
                                      OSD-CS best, a waiting job cut across its
                                      first merges, cuts and flushes during the
                                      elimination and labelling
cluster_edges        small, layout,   k* = 0, K* below lambda, an inconsistent
                     full             syndrome, convergence at pass 0, CLUSTER
                                      with OSD_E refused
cluster_soft         small, layout,   soft frames on a cluster bank
                     full
cluster_layered      small, layout,   a cluster bank with four and three layers
                     full
cluster_erase        small, layout,   map frames on a cluster bank, a map that
                     full             moves a column to the end of the order
cluster_ue           small, layout,   injected dense errors in and past the
                     full             region (the load's act), a CE read twice, a
                                      column-store UE that keeps merge 0
cluster_label_ue     small, layout,   timed dense upsets between the load's read
                     full             and the label read of a region column,
                                      before the load and past the region
cluster_switch       small, layout,   switches between an OSD-CS and a cluster
                     full             bank with jobs in flight, a job waiting on
                                      the other mode's sweep
rate_2048_cluster    small, layout,   rate_2048 on a cluster bank
                     full
full_latency_cluster full             full_latency on a cluster bank
frame_overlong       small, layout,   frames past every power of two up to 2^16
                     full             beats, disabled and on a valid soft ERASE
                                      bank, so the ingress beat counter saturates
==================== ================ =============================================

Unit tests
----------

========= ===================== ===============================================
test      builds                reference
========= ===================== ===============================================
bp        small (2 seeds),      the reference model's BP trace, with reset and
          layout, full          abort in mid-job, and planted schedule flags
gf2_elim  small, layout, full   vectors generated with galois, and the column
                                store behind the array: write cycles, stored
                                words and the injection on the first word.
                                Every third case is first aborted with the
                                step of its eighth non-pivot column, of the
                                column before it or of one of the three after
                                it (of any column when it has fewer), then run
                                whole, and every other abort is followed by a
                                start in the next cycle. Only the columns
                                stepped before the abort retire, only words
                                whose eighth entry steps three or more columns
                                ahead of it are written, and from the cycle
                                after the abort to the next job's first step
                                nothing retires, is written or takes the
                                injection
osd_cs    small, layout, full   a behavioural model of the sweep's group order,
                                with planted CE and UE flags on column-store
                                reads and the use mask of every read, and on
                                a cluster bank the cluster bests, the
                                combination and the record choice at
                                E0 + 15 + x, over 60 cluster trials a run
cluster_  small, layout, full   the elimination with the labeller behind it,
label                           against vectors of a set-based reading of the
                                region and cluster rules (gen_vectors.py):
                                the span flag's rise, every label read and
                                its cycle, K*, the id of every region
                                non-pivot, planted label flags and the done
                                cycle, with aborts and the labeller off
ecc       small                 the testbench's own encoder and decoder of the
                                specification's code, and a model of the
                                stored codewords for the RAM wrapper
carry     small, layout, full   the carry rule of Window banks written row by
                                row (u[i + SH'] for i + SH' < M), over random
                                M and SH of both banks, with voids, clears and
                                resets between 20,000 operations
========= ===================== ===============================================

The ecc test covers the chunk widths 64, 60 (adjacency), 32 (dense image of
the small build) and the last column-store chunk of each build (48, 56 and
8 bits). At each width it checks the check bits of 1,000 random words, every
single-bit error of 18 words, every pair of stored bits on two words, 4,000
random pairs and all 256 syndromes on four words, padding columns included.
The RAM wrapper runs at 64 x 256 in 64-bit chunks, 8 x 368 with a 48-bit last
chunk and 8 x 480 in 60-bit chunks, with random writes, reads, use masks and
injections. The proof harness of dv/formal runs there too, as concurrent
assertions on random input.

Corner cases of the requirements
--------------------------------

============================================ =============================== ==============================
corner case                                  tests                           cover points
============================================ =============================== ==============================
zero syndrome                                zero_syndrome, smoke, random    c_zero_syndrome
redundant checks, rank below M               redundant_checks (every OSD job c_rank_below_m
                                             of the small build's code)
all priors equal                             flat_priors                     c_flat_priors
BP converging on the last allowed iteration  last_iteration                  c_converged_last_iteration
lambda above the non-pivot count             lambda_above_k                  c_lambda_above_k
bank switch with a job in flight             bank_switch                     c_arm_in_flight,
                                                                             c_both_banks
D below the worst case                       d_below_worst, cutoff_race,     c_d_below_worst, c_cut_in_bp,
                                             random                          c_cut_in_osd, c_cut_in_sweep
both slots busy, release time passed         reject_reasons, close_jobs,     c_reject5_busy,
                                             close_releases                  c_reject6_late, c_both_slots
consumer not ready at release                overflow                        c_lost_header,
                                                                             c_lost_first_data, c_lost_last
each reset alone, in mid-traffic, and an     reset_midtraffic, reset_held,   none
access in the first cycle after it           reset_mid_packet
============================================ =============================== ==============================

The block has one clock and one reset, so reset_midtraffic, reset_held and
reset_mid_packet cover the reset rule whole.

Steps around a release
----------------------

Each case of the specification's table of a discontinuity around a committed
release has its own test. In every round job A is admitted with a short D and
job B holds the other slot with a full D, the time base steps at a chosen
cycle, and the test reads back every error record. It requires that each job
has either exactly one header or exactly one record, and that the record has
reason 8 and the time base of the step cycle (the cycle before the flush
cycle). A last frame after each round checks that the block decodes on the new
time base.

======================================== ==================== ===================
step cycle t                             test                 outcome checked
======================================== ==================== ===================
cycle before the header, forward and     step_before_release  A and B flushed,
back                                                          no header
the time base of t lands on R - 1 from   step_before_release  A and B flushed,
further back                                                  no header
header's cycle                           step_at_release      A sent and
                                                              checked, B flushed
each data beat of the packet             step_mid_packet      A sent and
                                                              checked, B flushed
cycle before, on and after the cutoff    step_at_cutoff       A and B flushed
======================================== ==================== ===================

Packets spared by a flush
-------------------------

A flush or a step after a header spares that packet, and the collision
reference it leaves must keep the header of a later frame out of the spared
packet and its gather. These tests need a packet longer than 16 beats, so
they run on the full build only, with the build's smallest case padded to
N = 2,048 and M = 64 (a frame of two beats, a packet of 32 data beats). Job A
has D = 41 and T_c at its header beat, so R_A = T_L + 40, and the header
leaves in cycle h. Frame B has D = 17 and R_B = T_L + 16. B is aimed by cycle
count from h - 20, so that a step on the way does not move it, and the test
fails when a flush cycle or a decision beat misses its aim. The scoreboard
checks every beat of A against the model, and the test reads back every
record. B is rejected with reason 7 when its header would leave before
h + 33, and it is sent after A otherwise.

======================================== ==================== ===================
event                                    test                 outcome checked
======================================== ==================== ===================
FLUSH in h + 1, B decided in h + 1, job  spared_flush         A whole, X reason
X behind A with a far R                                       9, B reason 7, a
                                                              frame with R in
                                                              h + 40 admitted
FLUSH in h + 8, h + 16, h + 17 and       spared_flush_beat    B reason 7 for
h + 32, B decided in the flush cycle                          h + 8 and h + 16,
                                                              sent after A from
                                                              h + 17
step in h, forward and back, B decided   spared_step_header   A whole, B reason
in h + 2                                                      7
step in data beat 1, 14 and 15, B        spared_step_beat     B reason 7 for
decided two cycles after the step                             beats 1 and 14,
                                                              sent in h + 33 for
                                                              beat 15
window bank with NC 64 (NB = 1), FLUSH   spared_window_gather B reason 7 for
in h + 5 and h + 17, B a START frame                          h + 5 inside the
decided in the flush cycle                                    gather, sent from
                                                              h + 17
FLUSH in h + 1 with B decided in h, and  spared_same_cycle    B reason 7, as it
steps in h and h + 3 with B decided in                        is compared in the
the step cycle (D = 5,017)                                    flush cycle after
                                                              the flush
======================================== ==================== ===================

The model's self-test (make test-model) runs the same rule on a bank of 2,048
columns: a software flush in h + 1, in beat 31 and in the last beat, a step in
h and in a data beat, a backward step after the packet, a flushed job whose
reference is dropped under a flush and under a step, a window job whose gather
outlasts its one data beat, and a frame admitted in the flush cycle, which
sets the reference after the flush. Most cases also check a frame released
exactly at the reference, which is admitted.

Timed events next to a flush
----------------------------

A flushed job or a resolved switch has no timed event after its flush cycle f,
even when f + 1 is its release, cutoff, active-bank change or retirement cycle
by the expected time of f. We aim the flush cycle at each of these with the
time base keyed as in the step tests. A software flush is placed by the cycle
in which its FLUSH write is accepted, which the scoreboard reports, and the
test fails when the flush cycle misses its aim.

======================================== ==================== ===================
flush cycle f                            test                 outcome checked
======================================== ==================== ===================
FLUSH accepted at R - 2, R - 3, R - 9    flush_eve            A and B each get
and R - 10 (f + 1 is the release or                           one record of
cutoff cycle for R - 2 and R - 10, f is                       reason 9, no header
the cutoff cycle for R - 9)
step landing on R - 2, R - 3, R - 9 and  flush_eve            A and B each get
R - 10                                                        one record of
                                                              reason 8, no header
step landing on B - 2 before B           switch_resolve_eve   switch cancelled,
                                                              the active bank and
                                                              the floor unchanged
                                                              through B + D
step landing on B + D - 2 after the      switch_resolve_eve   switch completed,
active bank changed                                           no floor set in f + 1
                                                              or later
the same, SW_DONE cleared in f + 1       sw_done_irq          SW_DONE and
                                                              TIME_STEP read
                                                              clear in f + 1 and
                                                              set after the
                                                              write, o_irq high
                                                              from f + 3
the same, IRQ_STATUS read in f + 2       sw_done_irq          SW_DONE and
                                                              TIME_STEP read set,
                                                              o_irq high from
                                                              f + 3
======================================== ==================== ===================

The arm tests place the applying cycle with the lag from offer to application,
measured first on a refused arm, and read BANK_STATUS with the AR handshake in
the cycles B, B + 1 and B + 2. The expected value follows from the cycle that
the scoreboard saw the handshake in. arm_next_cycle requires the active bank in
B + 1 and PENDING clear from B + D + 1 for D of 0 and 1, and then moves the time
base to just below 2^32 and to just below 3 x 2^32 for B = 2^32 (B - 1 borrows
from the high half) and B = 3 x 2^32 - 8 with D = 16 (B + D - 1 carries). FLOOR
must read B after each retirement.

An event in cycle t enters IRQ_STATUS at the end of t + 1. sw_done_irq
therefore requires a read with its AR handshake in t + 1 to find the bit
clear, a read in t + 2 or later to find it set, and o_irq to be low through
t + 2 and high from t + 3. It checks these cycles for the following events:

* SW_DONE of a retirement (t = B + D) in the arms of arm_next_cycle with D of
  0 and 1 and SW_DONE enabled. Six arms read IRQ_STATUS right after
  BANK_STATUS and check it by the cycle it sampled, and four more aim the
  read at t + 1 and at t + 2.
* SW_DONE and TIME_STEP of a switch completed in the flush cycle of a step
  (t = f), with SW_DONE enabled.
* TIME_STEP of a step with no switch pending (t = f).
* REJECT of a frame with TLAST on its header (t is its admission cycle).

The last three are run twice. In the first run IRQ_STATUS is read in t + 1
while a write clearing the bit takes effect there, and a later read must find
the bit still set. In the second the read is in t + 2. The test fails when a
read or the clearing write misses its aim. Both seeds pass.

switch_step_traffic runs four rounds: the switch cancelled (a forward step from
before B to after it) or completed (a backward step from after B to before
it), with the header in the step cycle and the DELAY write in the flush cycle,
or the other way round. The frame is bound with the pending switch, so it
leaves with the bank of its capture time against B, and the DELAY write is
refused. The header field, the records and BANK_STATUS are checked after each
round.

The late window of a step is covered by step_late_window (decided in t - 2:
admitted, then flushed with reason 8; decided in t - 1: late with the decision
beat's time; decided in t: admitted on the new time base and sent). A software
flush on a header is covered by flush_at_release, whose records carry the time
base of the cycle in which the write was accepted.

Memory protection
-----------------

The reference model keeps the error state of every RAM chunk: the codeword
bits that a stored write flipped, until the word is written again. RAM
contents outlive a reset in the model as in the block. The scoreboard tells
the model of every MEM_INJECT write, capture clear and IRQ_STATUS write with
the cycle it takes effect in, and of every stored table unit. It watches the
table port for these, takes the cycle after a unit's last beat as its write
cycle, and learns at BRESP whether the burst was written. A burst that a reset
cuts off keeps the units it stored before the reset, unless the lock would have
refused it, because the logic runs through the first reset cycle. A time-base
step moves the model's past reports, records, injections and clears onto the
new time base, and the units stored but not yet answered with them, so that a
read after a backward step sees them as the block does. The model applies an
armed injection to the first stored write of the selected RAM and bank that
covers the chunk, and only from the cycle after the arm.

For each job the model finds the counted chunks its reads touch by the use
masks of the specification and places each act: C_0 for the schedule (every
pass reads every slot below L), E0 for the dense image, the merge of group x
for column-store word x and E for the adjacency table. Acts at or after the
cutoff, and in or after the flush cycle, are dropped. From the acts it gives
the status, iterations, correction and header bit 21, the engine occupancy
that later jobs see, and the reports: one CE and one UE per job and RAM, each
counted, captured if first since the last clear (slot 0 first in a cycle) and,
for a UE, recorded with reason 10 + RAM in the order rejection, slot 0, slot 1.
The column-store write cycle of each word is one function of the model, so
that the specification's formula sits in one place. Dense reads are taken in
sorted order, the order of the load, for the first event of an act.

At the end of every test the scoreboard compares MEM_CE and MEM_UE (with the
other counters), both captures, IRQ_STATUS bits 8 and 9, and MEM_INJECT's ARM
and DONE with the model at the cycle of each read, and the records with every
other record. Every header's bit 21 is checked. An injection whose arm meets
column-store writes already planned for a job other than the last one cannot
be placed by the model and fails the test.

The injection helpers (inject_arm, inject_word, rewrite_unit, inject_at) are
tasks of the test class, so other tests can add injections. The reference
model's self-test (make test-model) checks the Hsiao columns of all 72 bits,
the schedule, dense, column-store and adjacency outcomes, the use masks, the
arm-cycle rule, covering writes, DONE after a disarm and the capture clear.

The stop tests place job A's cutoff, a software flush or the flush cycle of a
step in each cycle from four before to one after the write of a column-store
word that an injection is armed for. The testbench finds the write cycles by
its own elimination over the model's posteriors, with the model's sorted
positions, and requires the model's plan for a job with a full D to match.
MEM_INJECT must read the armed value after A when the stop came in or before
the write cycle, and DONE with ARM clear when it came after. Job B, the same
syndrome with a full D, must then leave MEM_INJECT with DONE and, when A did
not store the word, take the injection at its word 0: status OSD-0 with the
memory flag, a reason-13 record with the time base before its merge of group
0, one more MEM_UE and the capture of word 0, chunk 0.

============================================ ==================================
item of the memory-protection verification   tests
============================================ ==================================
model predicts marks, results, engines and   make test-model, every memory test,
registers, all checked against it            mem_random
single and double error, each RAM and bank   mem_single_double
schedule double error, both banks in flight  mem_sched_two_banks
dense error, converging and OSD jobs         mem_dense_paths
column store: merged, after the cutoff, last mem_cstore_groups
partly used word
column store of a cluster bank at group 0    cluster_cstore_first,
and at a later group                         cluster_cstore_later
a group-0 UE whose corrupted entry holds a   cstore_cl_many, cstore_cl_sixteen
pivot row of another cluster's best
chunk no reader uses                         mem_unused_chunks, mem_cstore_groups
adjacency error under the H.e check          mem_adj_check
injection during table traffic and a switch  mem_inject_traffic, mem_inject_switch,
                                             mem_inject_rules, mem_arm_on_write
D below the worst case with a mark pending   mem_cutoff_mark
errors with steps, flushes, switches, lost   mixed
beats and resets
release cycles exact, FIFO never flooded     every memory test, mem_record_flood
acts of both slots, steps, resets, edges     mem_both_slots, mem_both_ue,
                                             mem_step_act, mem_flush_act,
                                             mem_reset_inject, mem_use_edges
injection meeting writes, strobes, a cutoff  mem_inject_meet, mem_inject_strobe,
                                             mem_cstore_cut, mem_same_bit
column-store write around a cutoff, a flush  stop_write_cut, stop_write_flush,
or a step, the arm left for the next job     stop_write_step, stop_sweep_cut,
                                             stop_sweep_flush, stop_sweep_step
SECDED unit test and bounded proof           the ecc unit test, make formal
                                             (ecc_wide, ecc_narrow)
============================================ ==================================

Erasure map and scaling schedule
--------------------------------

The frame source sends ceil(N/64) erasure beats after the syndrome beats when
a frame is made with a map, with TLAST on the last, so a map can also be sent
to a plain bank or left off an ERASE bank. The scoreboard follows PARAM2 and
the ALPHA table of each bank from the table port, and hands every stored unit
to the model (lbo_model_set_params2, lbo_model_set_alpha). PARAM2 is cleared
at reset in the scoreboard and the model, and the ALPHA table is kept. The
expected length of a frame is SB + EB of its bound bank, taken at the header
beat, and the map beats are gathered and given to the model with
lbo_model_set_erase before the frame is decided. The OSD-0 cost check uses
the effective priors of the job.

The scoreboard also checks BRESP of every table burst: SLVERR for a burst of
the wrong shape, for a locked bank, and for a burst with a unit refused for
its strobes or its range (a PARAM word with a field out of range, an ALPHA
word with a byte above 16), whose other units are written. The lock is known
from the register shadow and the jobs in flight. In the few cycles after a
header in which the released job may still hold its slot for the H.e check,
BRESP itself decides between the lock and a write, as before. The response of
a table burst reaches the model at the clock edge that the master sees it, so
the table helpers wait one cycle before a test asks the model about the bank.

The plan's verification items map to tests as follows:

============================================ ==================================
item                                         tests
============================================ ==================================
erasure frames against the model, zero map   erase_map, erase_zero_map
zero map equals a plain bank at a complete D erase_zero_map
map of all ones, one column erased           erase_map
ERASE_LLR of -128, 0, 127 and equal to the   erase_llr
prior
iteration-0 hard decision of ep              erase_iter0
map bits at or above N                       erase_map
map to a plain bank, none to an ERASE bank   erase_framing
busy and late frames with maps               erase_framing
switch between an ERASE and a plain bank     erase_switch, mixed
with jobs of both in flight
rate and worst-case latency with maps        rate_2048_erase, full_latency_erase
constant table equals the PARAM alpha        alpha_constant
table that changes every pass, 0 next to 16  alpha_schedule
convergence on the last iteration            alpha_last_iteration
ALPHA unit out of range, locked writes       alpha_table_errors
reset clears PARAM2 and keeps ALPHA          params2_reset
maps and schedules under random disturbances mixed
mission invariants on every job              every test (the scoreboard and the
                                             job checker)
============================================ ==================================

The findings of the review of this plan (doc/design_review.rst, section
Review of the erasure-map and scaling-schedule plan) map to tests and cover
points as follows:

====== ======================================== ================================
id     tests or runs                            cover points
====== ======================================== ================================
A1     erase_iter0                              c_erase_converged_iter0,
                                                c_erase_fallback_iter0
A2     erase_prior_reload, erase_map, erase_llr c_erase_osd
A3     erase_zero_map                           c_erase_admitted
A4     alpha_table_errors, params2_reset        c_params2_locked
A5     alpha_schedule, alpha_last_iteration,    c_asched_job
       alpha_constant
====== ======================================== ================================

Note the following about these tests:

* A job cut off before its BP starts cannot occur. The BP engine is free from
  the cutoff of the job that holds it plus one, and the collision rule puts
  the next job's cutoff at least ceil(N/64) cycles later. erase_iter0 covers
  the nearest case, a job that waits for the engine and is cut off NB cycles
  after its BP starts, and cutoffs before C_0 of a job alone.
* The schedule UE at iteration 0 is a double error stored in slot 0 of the
  bank, which acts at C_0 of every job. The slot is rewritten clean after it.
* The testbench writes ALPHA at lbo_pkg::TBL_ALPHA_BASE and decodes the table
  of a burst from the package's bases, so the full build's DENSE table, which
  fills 0x4000 to 0x7FFF, is checked against the same map as the block.
* erase_prior_reload checks that its jobs run past check pass 0 and that the
  map changes the convergence of some of them. The testbench has no BP of its
  own, so it cannot show that a prior taken from the bank after BP start would
  change each result, only that the model and the block agree.

Every test of dv/tests/tests.txt, the new ones included, passed in the
simulator on the merged 1.2 RTL, 154 runs over the three builds.
Results of the new tests that measure a target:

=================== ==================== ====================================
test                builds               result
=================== ==================== ====================================
full_latency_erase  full                 2,555 cycles from the last erasure
                                         beat to the last merge (R - T_L of
                                         2,564 for a complete sweep), 2,580
                                         from capture with a lag of 4,
                                         within D = 3,072
rate_2048_erase     small, layout, full  no rejection and release error 0,
                                         with table writes to the other bank
=================== ==================== ====================================

A first run found that a one-cycle reset inside a check pass of an ASCHED job
stopped the BP router's scaling assertions, which did not allow the clear of
the job at the end of the reset. That is fixed, and params2_reset keeps the
case. Counted in the simulator, each of the 14 new cover points of
lbo_tb_cover.sv is hit by the 13 small-build tests of this section, and make
coverage counts them as hit too (see Coverage).

Soft syndromes and frame kinds
------------------------------

A soft frame leaves the frame source as ceil(M/8) beats of eight signed
bytes, check 8(b-1)+k in byte k of beat b, with random bytes for the checks at
or above M. The header beat's TUSER carries the job ID and the two kind bits,
SOFT_FRAME at bit 16 and MAP_FRAME at bit 17. They follow the frame's real
kind (soft values, a map) unless a test forces them, so a test can send a
frame that differs from its bank in the kind bits alone.

The scoreboard follows PARAM3 of each bank from the table port, as it follows
PARAM2, and hands each stored word to the model (lbo_model_set_params3). It
expects SLVERR for a PARAM3 word with ORDER above 4 and clears PARAM3 at
reset. The expected length of a frame comes from its bound bank, SB of the
bank's kind plus EB. At the decision beat the scoreboard gives the model the
kind bits (lbo_model_set_kind), the soft values (lbo_model_set_soft) and the
map before lbo_model_frame, so the kind check is the model's.

On the correction port a job bound to a SOFT bank has PB = NB + FB beats after
its header, FB = ceil(M/64). The scoreboard takes PB from the job's own bank
at admission, so a bank switch cannot change it, and checks:

* the beat indices and TLAST at PB, and that the model's FB is the same,
* every flip beat against lbo_model_job_flips, and flips of checks at or above
  M at 0,
* H e xor f = s where the status says OSD ran or BP converged, with f the
  flips that the packet carried and s the signs of the soft values,
* for statuses 1 to 3, that the flips sent are f_I of the model's BP trace
  (lbo_model_trace_flips), and the rank and the OSD-0 cost from the
  testbench's own elimination of s xor f_I.

Soft values are drawn around the syndrome of a data error. A check reads mu
where it is satisfied and -mu where it is violated, and a few chosen checks
read the other sign with a low reliability, as a measurement error does.
Values with a wanted behaviour (no convergence and a complete sweep,
convergence only through a flip) are found with the model's BP trace and its
probe.

The padded code is surface3 with checks and columns that have no edge added
by the test: N 40 and M 16 on the small build, 100 and 24 on the layout build,
448 and 64 on the full build. On these sizes a hard frame with a map is as
long as a soft frame without one (2, 3 and 8 beats). Its tables differ from
surface3's only in PARAM, the priors (20 on every added column) and zero ADJ
and DENSE units, so no edge is moved. The test writes its params.txt, h.txt
and priors.txt for the model into a folder under /tmp, or under +WORK when
that is given, and removes it when the test ends.

The plan's verification items map to tests as follows:

============================================ ==================================
item                                         tests
============================================ ==================================
soft frames with mu = 0, mu = 63, v = -128   soft_frames
and a check with no edge
a soft job that converges only through a     soft_flip_converge
flip
a soft job cut off in BP, so the flips of    soft_cutoff
the last completed iteration leave
a schedule UE in the middle of a soft job's  soft_cutoff
BP
frame-length errors both ways                frame_kind
kind bits that disagree with the bound bank, frame_kind
for every pairing and at M up to 8
bank switch between hard and soft with a job soft_switch, mixed
in flight
rate_2048 and full_latency in soft mode      rate_2048_soft, full_latency_soft
both features at once                        full_latency_soft (with ERASE and
                                             ASCHED), full_latency_osde and
                                             rate_2048_osde (soft at ORDER 4)
soft frames with maps and a schedule         soft_erase_alpha
reset clears PARAM3                          soft_reset
soft banks under random disturbances         mixed
============================================ ==================================

The findings of the review of the plan (doc/design_review.rst, section Review
of the soft-syndrome and exhaustive-sweep plan) that concern soft syndromes
map to tests, runs and cover points as follows:

====== ======================================== ================================
id     tests or runs                            cover points
====== ======================================== ================================
T2     the soft logical-failure runs of make    none
       lfr
T4     frame_kind (the hard frame 0x03 to a     c_kind_B_bank_F_frame, the 12
       soft bank at M = 6, every pairing at     pairings
       M = 6 and on the padded code)
====== ======================================== ================================

The soft jobs of these tests also hit c_soft_status0_* to c_soft_status5_*,
c_soft_flips_bp and c_soft_flips_osd.

Note the following about these tests:

* The interface gives the example N = 448, M = 64 for a hard frame with a map
  as long as a soft frame without one. N = 448 needs the full build, so the
  layout build runs the same case at N 100, M 24.
* With reliability 63 on every check a soft job must decode as a hard job.
  soft_frames compares such jobs with the same syndrome on a hard bank that
  holds the same code, at a D that completes both, and expects no flip.
* A check with no edge has parity 0, so only its flip can satisfy it. With a
  low reliability it flips in iteration 1. With a high one it never flips, and
  s xor f_I lies outside the column space, so OSD ends as inconsistent.
  check_no_edge, the last part of soft_frames, fails unless some flip lands on
  such a check.
* soft_flip_converge searches at most 400 draws and fails when it finds none.

Each of these tests passed in the simulator on the 1.3 RTL on every build it
is listed for, 24 runs. In the same session every line that
dv/tests/tests.txt then held passed with the final scoreboard (123 small, 57
layout and 31 full runs).
Results of the tests that measure a target:

=================== ==================== ====================================
test                builds               result
=================== ==================== ====================================
full_latency_soft   full                 complete on a cutoff one cycle after
                                         the last merge and partial on it, so
                                         2,555 cycles from the last soft beat
                                         to the last merge (R - T_L of 2,564
                                         for a complete sweep), the same with
                                         ERASE and ASCHED, and 2,608 from
                                         capture with a lag of 4, 32 soft and
                                         8 erasure beats, within D = 3,072
rate_2048_soft      small, layout, full  no rejection and release error 0,
                                         with table writes to the other bank
=================== ==================== ====================================

Exhaustive sweep
----------------

The exhaustive-sweep tests (dv/tb/lbo_tb_test_osde.sv) write PARAM3 through
the table port into a bank that is not locked, and the scoreboard follows it
as it follows PARAM2. Besides the scoreboard's checks against the model, each
test computes lambda', the group count G, the candidates scored after each
group and the merge cycle ``E0 + 13 + x`` from the specification's formulas
and checks the status and scored field of every job it places against them.

Syndromes with a given winner are found with the model's probe
(lbo_model_probe), which decodes a syndrome to completion outside the job
state and gives the winner's candidate index and weight, and whether a later
candidate has the same cost. The index gives the winner's group through the
colexicographic lists. The testbench counts the non-pivot columns that a
correction flips from its own sort and elimination of the model's posteriors,
so a weight-3 or weight-4 winner that leaves with a column missing shows as a
wrong count as well as an H·e mismatch.

The plan's verification items map to tests as follows:

============================================ ==================================
item                                         tests
============================================ ==================================
OSD_E at each w from 0 to 4                  osde_orders, osde_soft
group boundaries of every lambda, partly     osde_lambdas
empty last groups
lambda' below lambda and lambda' = 0, each   osde_short
followed by a second job
ties across weights, the earlier candidate   osde_ties
wins
weight-3 and weight-4 winners, complete and  osde_wide_winner
cut off just after their merge
cutoffs inside the weight-3 and weight-4     osde_cutoff
groups
ORDER 5 to 7 refused, the bank unchanged     param3_errors
bank switch between the two sweep modes      osde_switch, mixed
with a job in flight
full_latency and rate_2048 in E mode at      full_latency_osde, rate_2048_osde
full size, hard and soft
soft frames in E mode, OSD on s xor f        osde_soft, full_latency_osde,
                                             rate_2048_osde, mixed
erasure maps in E mode, effective priors in  osde_erase, mixed
the candidate costs
E mode and soft banks under random           mixed
disturbances
============================================ ==================================

The findings of the review of the plan (doc/design_review.rst, section Review
of the soft-syndrome and exhaustive-sweep plan) that concern the sweep map to
tests and cover points as follows. T2 and T4 are covered by the logical-failure
runs and the soft-syndrome tests.

====== ======================================== ================================
id     tests or runs                            cover points
====== ======================================== ================================
T1     osde_wide_winner, osde_cutoff,           c_osde_winner3, c_osde_winner4,
       osde_lambdas                             c_osde_cut_weight3,
                                                c_osde_cut_weight4
T3     every exhaustive-sweep test (the         c_osde_order4
       scoreboard checks every header field in
       the 1.3 layout), full_latency_osde
       (scored 2,517)
T5     param3_errors (ORDER above 4)            none
T6     osde_short, osde_orders, osde_soft       c_osde_empty, c_osde_order0
====== ======================================== ================================

Note the following about these tests:

* A merge in the cutoff cycle is dropped, so a cutoff on the merge of group x
  releases the best of groups 0 to x - 1, and a cutoff one cycle later
  includes group x. An empty sweep is cut off on E0 + 13 with status OSD-0 and
  scored 1, and on E0 + 14 with status sweep complete and scored 1.
* The second job of each osde_short pair must wait for the OSD engine and not
  for BP, so the bank runs the most iterations whose BP fits in the OSD
  engine's time (5 on the small build, 8 on the layout build, 29 on the full
  build). The frame source's lead from send to decision beat is measured on
  the first frame, and the test fails when the second decision beat misses its
  aim. A handover aimed at E0 + 13 must slip to E0 + 14, and one aimed at
  E0 + 14 or E0 + 15 must not, so an OSD engine freed one cycle late or early
  changes the status of the second job cut off on its OSD-0.
* lambda' below lambda needs fewer than 16 non-pivot columns, which only the
  small build's tiny case has (K of 13). The codes of the layout and full
  builds have 52 or more, so osde_short runs that part on the small build only
  and prints ``short_lambda_run 0`` on the others.
* param3_errors expects every PARAM3 word with ORDER above 4 to be refused,
  also with OSD_E clear, because the interface refuses the word by its ORDER
  field alone. ORDER is ignored in decoding while OSD_E is clear.
* A cutoff test uses a syndrome with a weight-4 winner where the probe finds
  one, so that the released correction changes across the cutoffs.

Every exhaustive-sweep test passed in the simulator on the RTL of the shared
tree as the sweep and the soft syndromes were integrated, 32 runs over the
three builds (tools/run_tests.sh). The tests that measure a target gave:

=================== ======= ==================================================
test                build   result
=================== ======= ==================================================
full_latency_osde   full    315 groups and 2,517 candidates. 2,822 cycles from
                            the last syndrome beat to the last merge for a
                            hard and for a soft frame, which is 2,839 from
                            capture for the hard frame (lag 4, 4 beats) and
                            2,867 for the soft frame (32 beats), within
                            D = 3,072. Complete with the cutoff one cycle
                            after the last merge, partial on it
rate_2048_osde      full    6 hard and 6 soft frames at one per 2,048 cycles
                            with table writes into the other bank: no
                            rejection, release error 0
=================== ======= ==================================================

Layered schedule
----------------

The layered tests (dv/tb/lbo_tb_test_layered.sv) write PARAM4 and then PARAM3
into a bank that is not locked, and the scoreboard follows both words as it
follows PARAM2. It hands every stored word to the model
(lbo_model_set_param3_word, lbo_model_set_param4_word) and checks that the
model refuses exactly the words its own rule refuses: ORDER above 4, CLUSTER
with OSD_E, and a boundary below the one before it, every boundary counted.
Reset clears both words in both banks.

Every test shows from the model that its situation arose. The model's BP is
run on the bank as loaded and again with LAYERS cleared, and a test that finds
no job whose convergence pass or hard decision differs from flooding fails,
because a block that ignored its layers would pass it too. The cutoff tests
take the expected iteration field from C_k and V_k, and the scoreboard checks
the hard decision and flips of that pass against the model's layered trace.
On the 1.3 RTL every layered test fails.

============================================ ==================================
item                                         tests
============================================ ==================================
G from 2 to 8, random and even boundaries    layered_basic, mixed
empty layers, boundaries at or above M,      layered_empty
LAYERS set with PARAM4 at reset
convergence on pass I, I no multiple of G    layered_last_pass
a cutoff in mid pass, on V_k and on V_k + 1  layered_cutoff, layered_soft
soft frames, erasure maps, ASCHED            layered_soft, layered_erase,
                                             layered_alpha, mixed
a switch between a flooding and a layered    layered_switch, mixed
bank with a job in flight
refused PARAM3 and PARAM4 words, reset,      param4_errors, mixed
access in the first cycle after reset
rate and latency at full size, G = 8         rate_2048_layered,
                                             full_latency_layered
============================================ ==================================

The BP unit test also runs layered jobs against the model on every build: G
from 2 to 8 in even layers and with random boundaries, LAYERS with PARAM4 at
reset, a one-check layer first and last, convergence on the last pass,
ASCHED, an erasure map, soft jobs, and an abort and a reset in mid-job. It
counts the layered jobs whose decode differs from flooding, which must be
above 0. The router and lanes carry the assertions a_layer_of_pass,
a_range_of_layer, a_range_in_check_pass, a_flooding_range, a_rest_kept,
a_rest_flip_kept and a_rest_silent.

The model's self-test (make test-model) traces 300 random layered banks pass
by pass against a separately written layered min-sum, checks that LAYERS set
with PARAM4 at reset equals flooding iteration t at pass tG + G - 1, and that a
layered bank keeps the flooding timing.

Cluster-local OSD
-----------------

The precise situations of cluster-local OSD depend on the sorted order, which
BP decides. The tests (dv/tb/lbo_tb_test_cluster.sv) take that lever away with
hand-built codes of alpha 0, whose posteriors are their priors. They are
committed in dv/tests/cases/BUILD/cluster, written by
dv/gen/lbo_cluster_cases.py with the outcome of the script's own decode after
every merge. Each test checks the
scoreboard against the model, the model's cluster probe
(lbo_model_probe_cluster, lbo_model_probe_merge) against the script (k*, K*,
the cluster count, the improved clusters, the combination and the result after
every merge), and the packet's status, scored and correction against the
script. A copy of the script with one wrong correction bit made cluster_two
fail.

============================================ ==================================
item                                         tests
============================================ ==================================
two clusters that each need a flip, the      cluster_two
combination beating every single candidate
more than eight components, id 7 shared,     cluster_many
ids freed before a new component
a merge of two labelled clusters             cluster_merge, cluster_many
columns after k* that would join two         cluster_past_kstar
clusters
weight-2 pairs across clusters               cluster_split_pairs
a flip past the region, OSD-CS best kept     cluster_vs_cs, cluster_ties
ties within a cluster and against the        cluster_ties
OSD-CS best
cutoffs between merges that improve          cluster_cutoff
different clusters, merges at E0 + 15 + x
k* = 0, an inconsistent syndrome, lambda     cluster_edges
above K*, CLUSTER with OSD_E refused
soft frames, layers, erasure maps            cluster_soft, cluster_layered,
                                             cluster_erase
a UE in the load, in the labelling only,     cluster_ue, cluster_label_ue
and past the region
a switch between OSD-CS and cluster mode     cluster_switch, mixed
rate and latency at full size                rate_2048_cluster,
                                             full_latency_cluster
============================================ ==================================

The cluster_label unit test runs the labeller behind the elimination against
vectors of its own, among them the review's U2 and U3 columns, up to 40
single-check components with copies in clusters 1, 5 and 7, zero columns,
k* = 0, k* = N (512 on the full build), inconsistent syndromes, and aborts in
mid-region. The model's self-test compares 3,000 random codes with a plain
recomputation of k*, K*, the clusters, the release decision and the released
vector, and the double build with the fixed build on 4,000 runs where both
must agree exactly, over every sweep mode, soft checks, layers and erasure
maps.

cluster_label_ue flips dense codeword bits through a backdoor in the RAM
models at a time between the load's read and the label read of a region
column, which the specification gives, and the model takes the same upset
through lbo_model_dense_flip.

Large matrices
--------------

A bank with N above N_OSD runs OSD on its N' = N_OSD least reliable columns.
The tests of this part (dv/tb/lbo_tb_test_large.sv) read their codes from
dv/tests/cases/BUILD/large, where the generator commits them with their tables
(circ_w2, circ_w6 and five boundary codes, see the generator's notes), so the
testbench, the model and the block all get the same code. We use two families
of codes:

* Circulant codes ``H = [C_0 | .. | C_(B-1)]`` with B = N / M blocks, each an
  M x M circulant with w ones per column at random offsets, and priors drawn
  from 9 to 18. Every check and every variable-node bank then has degree Bw,
  so w = 6 gives L = L_MAX on both builds (24 and 96). The column weight is
  even, so the rank is below M and a syndrome of odd weight is outside the
  span of H.
* Boundary codes with alpha 0 and I = 1, whose posteriors equal their priors.
  The low columns (prior 4) cover only the inner checks 0 to M/2 - 1 and sort
  first, and the first M/2 of them are unit columns. Sixteen tie columns
  follow, spread evenly over the column range, and tie column t covers inner
  check t and outer check M/2 + t. The high columns (prior 100) sort last and
  cover every outer check. With N_OSD - k low columns the first k sorted tie
  columns are OSD columns. The syndrome h of an OSD tie column then decodes to
  that column alone with status 1, and h of any other tie column gives status
  5, although it is in the span of H.

The scoreboard checks every packet against the model as in every other test.
The boundary tests also check the status, the rank (M/2 + k) and the
correction against the construction. large_span checks with the testbench's
own elimination that each of its syndromes lies in the span of H and in or
outside that of the OSD columns as intended, and that the model's cluster
probe gives k* = N' for the syndrome that needs the last OSD column.
large_basic checks that no OSD result sets a column outside the job's OSD
columns, which it takes from the model's posteriors by the sort rule. A copy
of the test that took the OSD tie columns from the wrong end of the group made
large_sort_boundary fail on 30 checks.

============================================ ==================================
item                                         tests
============================================ ==================================
N = N_MAX, every status from 0 to 5          large_basic
OSD results only on the job's OSD columns    large_basic
equal bins across sorted position N_OSD,     large_sort_boundary
with 1, 8 and 15 tie columns inside, so that
the column index decides
s' outside the span of the OSD columns but   large_span
inside that of H (status 5), and s' that
needs the last OSD column (k* = N'), on
OSD-CS, cluster and exhaustive banks
L = L_MAX with BP converging on pass I       large_long_schedule
cutoffs in the sort, in the load and around  large_cutoff
E0, a job that waits for the OSD engine
behind such a cutoff, and S rounded up to a
multiple of 8
erasure maps of EB = ceil(N/64) beats (64    large_features
at full size), soft frames, ASCHED, layers,
cluster and exhaustive banks, and soft
frames with a map on a layered cluster bank
the first and last unit of every table of    large_table_map
both banks, bursts across a table end,
bursts into the gap after a table, into the
selected bank and with address bits above
the bank bit
DELAY of 8,191, 8,192, 9,216, 32,768 and     delay_limit
65,535 read back and used, and a collision
behind a frame at 65,535
packets of 64 data beats with TREADY low on  large_packets
the header, the first, a middle and the last
data beat, three times in one packet, and on
beat 68, the last flip beat of a soft packet
latency and rate at N = 4,096, M = 256,      full_latency_large,
L = 96, I = 32 and lambda 16                 rate_8192_large
posteriors in every bin from 0 to 63, below  large_key_spread
-128 and above the clamp, OSD columns taken
from the top bin by index, and the rounded
scaling of a bank wider than N_OSD
============================================ ==================================

=================== =========== ================================================
test                builds      what it drives
=================== =========== ================================================
large_basic         small, full circulant code with N = N_MAX and w = 2 (I = 8
                                on the small build, 4 on the full one). One
                                frame per status: a converging error, a sweep
                                in full, cut after its first merge, at E0 + 1
                                and in the middle of the sort, and a syndrome
                                of odd weight. Then six random errors of weight
                                1 to 16, and four on the case folder hgp128 or
                                hgp4096 (N = N_MAX)
large_sort_boundary small, full boundary codes with 1, 8 and 15 tie columns
                                inside (N = 128 and 1,024). h of every tie
                                column on the small build, and of the tie
                                columns 0, k - 1, k and 15 on the full one
large_span          small, full boundary code with 8 tie columns inside, whose
                                priors fall with the column index, so the bins
                                and not the index decide. Five syndromes (h of
                                the last OSD column, of the column one position
                                past N', of two OSD tie columns, of an OSD and
                                a later tie column, and of a high column past
                                the OSD span), each on an OSD-CS, a cluster and
                                an order-2 exhaustive bank
large_long_schedule small, full circulant code with w = 6 (L = L_MAX) and I = 8,
                                BP converging on pass I with full D and with
                                the cutoff on that pass and one cycle later,
                                then a sweep in full
large_cutoff        small, full the code of large_basic, one syndrome with
                                13 cutoffs from C_I to E0 + 1, then two pairs
                                of jobs, the first cut off in the middle of its
                                sort or its load and the second behind it.
                                Last, cutoffs at E0, E0 + 1, E0 + 13 and
                                E0 + 14 on a boundary code with N = 121 or
                                1,017, where S / 4 differs from N / 4 rounded
                                either way
large_features      small, full the code of large_basic in both banks. Three
                                frames each with an erasure map, soft frames,
                                ASCHED, four layers, CLUSTER, OSD_E of order 4,
                                and soft frames with a map on a bank of two
                                layers with CLUSTER, each feature set in the
                                bank not selected
large_table_map     small, full the code of large_basic in both banks. In each
                                bank in turn, the first PARAM word, PARAM4, the
                                first and last ALPHA word, and the first and
                                last unit of PRIOR, ADJ, SCHED and DENSE with
                                the case's own words, then the refused bursts
                                and one into the selected bank, then two frames
                                on that bank
delay_limit         small, full the build's case with the DELAY values above,
                                then frames at D = 65,535, 9,216 and 65,535
                                sent one after another, of which the second
                                collides
large_packets       full        the code of large_basic, five packets with
                                TREADY drops and a clean one, then two packets
                                of a soft bank (68 beats after the header), the
                                first with TREADY low on its last flip beat
full_latency_large  full        circulant code of 4,096 x 256 with w = 6
                                (L = 96), I = 32 and lambda 16, one syndrome
                                whose sweep completes, with the cutoff one
                                cycle after its last merge, on it, and at
                                D = 9,216
rate_8192_large     full        the code of full_latency_large, six frames at
                                one per 8,192 cycles with D = 9,216 and the
                                code written into the other bank throughout
large_key_spread    full        the case folder hgp4096 (I = 32), frames of
                                random errors of weight 2 to 41 that reach OSD,
                                chosen with the model until their posteriors
                                fill all 64 bins and include a frame whose OSD
                                columns reach into the top bin and one with a
                                posterior below -128. Each packet's rank and
                                status are checked against the rank and span
                                of the OSD columns that the testbench takes
                                from the model's posteriors by the sort rule,
                                and those columns against the model's sorted
                                positions
=================== =========== ================================================

The full build's codes of these tests have N = 4,096, apart from the boundary
codes, and their tables hold 22,700 to 26,000 words a bank.

large_key_spread runs on the full build only. On the small build's hgp128 the
posteriors of random errors filled 36 of the 64 bins in 400 model decodes, so
the test could not show the whole key range there. The rounded scaling of a
wide bank is still exercised on the small build by the hgp128 frames of
large_basic, which the scoreboard checks against the model.

large_key_spread was written after the rest of this section and waits for the
rounded scaling in the RTL (see known issues). On the RTL that takes the floor
it fails with the current model (tools/run_tests.sh, seed 1, 25 frames and
1,235 errors, the first on frame 2). Run by hand on the same RTL with the
release 1.4 model, which takes the floor on every bank, it passes (seed 1, 28
frames filling all 64 bins).

Every test of this section passed on the shared tree of the large-matrix
change with the new model, one seed on each build (tools/run_tests.sh), and
the small tests also on seeds 2 and 3. With three runs in parallel a small
test took 14 to 54 s and a full-build test 86 to 239 s, build included, and
up to 94 s and 6 min on a more heavily loaded machine. The longest test on
both builds is delay_limit, whose frames wait up to 65,535 cycles for release.
The tests that measure a target gave:

=================== ======= ==================================================
test                build   result
=================== ======= ==================================================
full_latency_large  full    K = 258 on the syndrome found, last merge at
                            T_L + 8,911. With K = N_OSD the formulas give
                            T_L + 8,942, so a complete job needs
                            R >= T_L + 8,951, within D = 9,216 (lag 4,
                            4 beats). Complete with the cutoff one cycle
                            after the last merge, partial on it, complete at
                            D = 9,216, release error 0
rate_8192_large     full    6 frames at one per 8,192 cycles with D = 9,216
                            and table writes into the other bank: no
                            rejection, every sweep complete, release error 0
large_packets       full    64 data beats a packet and 68 beats after the
                            header of a soft packet, six damaged packets
                            counted as six overflows
=================== ======= ==================================================

Window banks
------------

A window job decodes raw xor K, where K is the carry that the checks of the
windows before it leave. The scoreboard keeps its own K from the packets it
has seen: a START header clears it, and at the end of each window packet it
takes the update of the committed columns (through the model's carry rule,
``lbo_model_carry``), or 0 when the model voids the check. Every window
header is then checked twice: the model's s against raw xor K, and the data
beats against the model's correction on the NC' commit columns, with NB =
ceil(NC'/64). The tests are in dv/tb/lbo_tb_test_window.sv,
dv/tb/lbo_tb_test_window2.sv and dv/tb/lbo_tb_test_window_edges.sv. Where a
test needs a window to decode a chosen syndrome, it sends raw = s xor K with K
from the scoreboard, after the window before it has left.

============================================ ==================================
item                                         tests
============================================ ==================================
a stream of windows, some taking K at        window_stream
admission and some waiting for the check of
the window before
START in mid-chain, with its predecessor     window_start_mid
pending and after it
each rejection reason on a window bank, an   window_chain_break
empty flush, a flush of a window job and a
voided check (of a window in mid-chain and
of a START job), each followed by reason 14
until a START mends the chain
PARAM5 at its reset value (V5)               window_param5_reset
NC from 1 to N_MAX and SH from 0 to M_MAX    window_limits
PARAM3 with SOFT and WINDOW, PARAM5 out of   window_soft_refused
range, a soft frame on a window bank and
START on a plain bank
reset in mid-chain, a frame in the first     window_reset
cycle after it, reason 14 until START
a flush that leaves a released predecessor   window_flush_survivor
in its check, and a START right behind it
(V1 case a)
a software flush in the admission cycle of   window_flush_admit
a window frame, with and without START
(V1 case b)
a successor cut off before its BP, which     window_succ_cutoff
still takes K
a UE that voids a check, with the header of  window_check_ue
the successor before and after E + 3 (V4)
a predecessor cut off in BP, on OSD-0 and in window_pred_cutoff
the sweep, whose commit the successor takes,
after the check and waiting for it
D too large for the window period: busy      window_large_delay
rejections, reason 14 after them, recovery
with a START and a period that meets the
slot rule (V2)
first, steady and last windows on banks of   window_switch
their own code, NC and SH through bank
switches, and a plain bank in mid-chain
erasure maps, ASCHED, layers, cluster and    window_features
the exhaustive sweep on window banks
latency and rate at N = 4,096, M = 256,      full_latency_window, rate_window
L = 96, I = 32 and lambda 16
a successor's header around E + 3 of a       window_void_header
voided START check
a window frame between the check ends of a   window_void_behind
voided START and its successor, with and
without a START between them
a window job behind a voided check that      window_void_osd
takes K = 0 and its memory flag, then runs
BP and the whole sweep
a frame released PB and PB + 1 cycles after  window_collision
a window packet, NC from 1 to N_MAX
a START that takes a K with a row at or      window_start_clear
above SH', after the chain drained and
admitted in its predecessor's check (two
cycles in, in E and in E + 1)
a plain job behind a window job whose        window_cut_grant
cutoff falls in the cycle its BP would
start, and that cutoff one cycle either side
the same with the plain job's cutoff at the  window_cut_grant_iter
end of its variable pass k, for a BP start
one cycle after that cutoff, for every k
below I = 2 and I = 3
the same, among random disturbances, with    mixed (grant event)
the window bank's kind, the plain bank's
kind and D drawn at random
window banks among random disturbances       mixed
============================================ ==================================

===================== ============ ==============================================
test                  builds       what it drives
===================== ============ ==============================================
window_stream         small,       the build's case with NC = N/2 and SH = M/4,
                      layout, full 10 windows (4 on the full build), three in
                                   four at the period that waits for the check
                                   before and one at the period that finds it
                                   done
window_start_mid      small,       9 windows with START on the first, fourth
                      layout       and seventh
window_chain_break    small,       after each rejection reason 1 to 7, an empty
                      layout       software flush, a flush of a window in BP and
                                   a voided check, two windows without START
                                   (reason 14), a START and a window after it
window_param5_reset   small,       5 windows on a window bank that never had a
                      layout       PARAM5 write, before and after a reset
window_limits         small,       4 windows for each of six NC and SH pairs,
                      layout       from NC = 1 to N_MAX and SH = 0 to M_MAX
window_soft_refused   small,       refused PARAM3 and PARAM5 words, then a soft
                      layout, full frame on a window bank and START on a plain
                                   bank (reason 3)
window_reset          small,       three resets in mid-chain, a frame in the
                      layout       first cycle after each, then a window
                                   without START
window_flush_survivor small,       a software flush in the cycle of the
                      layout       predecessor's header and one and two cycles
                                   later, with a START at once
window_flush_admit    small,       a software flush in the admission cycle of a
                      layout, full window frame, twice with START and twice
                                   without
window_succ_cutoff    small,       successors two to four cycles behind a START,
                      layout       cut off while they wait for its check
window_check_ue       small,       an adjacency UE in bank 1, a START and a
                      layout       successor 4 cycles or D/2 behind it, then a
                                   window that is refused with reason 14
window_pred_cutoff    small,       8 predecessors on syndromes where BP fails,
                      layout       cut off after check pass 2 (status 4), at
                                   E0 + 1 (status 3) and at E0 + 14 and E0 + 16
                                   (status 2), each followed by a successor at
                                   full D, four times after the check and four
                                   times right behind it
window_large_delay    small,       D = 2P + 64 with the period P that waits for
                      layout       the check, 10 windows with START on the
                                   first and seventh, then 8 windows with START
                                   on the first at P = (D + NB + ceil(N/8) +
                                   6) / 2 + 8 and the same D
window_switch         small,       bank 1 with hgp (NC = 3N/4, SH = M/2) and
                      layout       bank 0 with the build's case (NC = N/2,
                                   SH = M/4): 2 first windows, a switch with the
                                   second in flight, 4 steady windows while
                                   bank 1 is loaded with surface3 (NC = N,
                                   SH = M/2), a switch back and 2 last windows,
                                   then bank 0 plain with 2 frames and 3
                                   windows on bank 1 without START
window_features       small,       the build's case in both banks, 4 windows
                      layout       each with an erasure map, ASCHED, four
                                   layers, CLUSTER, OSD_E of order 4, order 2
                                   with ASCHED, and a map with two layers and
                                   CLUSTER, each with random NC and SH, one
                                   chain across all seven
window_void_header    small,       an adjacency UE in bank 1, 8 rounds of a START
                      layout       and a successor whose header falls at E + 1 to
                                   E + 8 of the START's voided check, so that 6
                                   headers carry the memory flag
window_void_behind    small,       an adjacency UE in bank 1, twice: a START, a
                      layout       window 4 cycles behind it and a window frame
                                   admitted 8 cycles after the START's check end
                                   (reason 14), then a START, a window behind it,
                                   a START 8 cycles after the first check end and
                                   a window frame 8 cycles after the second
                                   (admitted)
window_void_osd       small, full  a random code (N 36 to 44, M 10 to 14,
                                   I = 2) as a window bank with NC = N and
                                   SH = 0, adjacency word 0 stored with a
                                   double error by an arm before the load.
                                   Rounds of a START with D = 41 and a window
                                   captured 5 cycles after it, admitted before
                                   the START's check end, whose D covers the
                                   sweep and whose syndrome BP does not solve
window_collision      small,       the build's case with NC of 1, 63, 64, 65,
                      layout       N/2, N and N_MAX: a START, then a START
                                   released PB cycles after it (reason 7) and one
                                   released PB + 1 cycles after it (admitted)
window_start_clear    small,       the build's case with NC = N/2 and SH = M/4,
                      layout       four rounds of windows until K has a row at
                                   or above SH', then a START admitted after the
                                   chain drained, two cycles into the check of
                                   the window before it, in that check's end E
                                   and in E + 1, and two windows after it. A
                                   round is sent again, up to four times, until
                                   its START takes such a K, because the START's
                                   own update shifts the other rows out and a
                                   missed clear would not show
window_cut_grant      small,       the build's case as a window bank (NC = N,
                      layout, full SH = M/4) on bank 1 and hgp (small build) or
                                   the build's case on bank 0, with D = 300: a
                                   START P, a window W waiting for P's check end
                                   E and cut off in E + 1, E + 2 or E + 3, and a
                                   plain job Y with a zero syndrome on bank 0,
                                   behind a pending switch, admitted in E + 1,
                                   with its cutoff at C_0 of the start E + 3. W
                                   must leave with status 4 and 0 iterations,
                                   and Y with status 0 when W is cut off in
                                   E + 1 and status 4 otherwise
window_cut_grant_iter small,       the rounds of window_cut_grant with bank 0 at
                      layout, full I = 2 and then I = 3 and Y on a syndrome that
                                   BP does not solve, chosen where the hard
                                   decisions after k and k + 1 passes differ,
                                   with its cutoff at V_k of the start E + 3
                                   for each k below I (15 rounds). Y must leave
                                   with status 4, k iterations and the hard
                                   decision of iteration k, and with k + 1 when
                                   W is cut off in E + 1
full_latency_window   full         the circulant code of full_latency_large as
                                   a window bank (NC = N, SH = M/2): a START
                                   and two windows decoding a syndrome whose
                                   sweep completes, with the cutoff one cycle
                                   after the last merge, on it, and at
                                   D = 9,216
rate_window           full         the same code (SH = M/4), 6 windows at one
                                   per 10,240 cycles with D = 9,216 and the
                                   code written into bank 0 throughout, each
                                   decoding a syndrome on which BP fails
===================== ============ ==============================================

Every window test of dv/tests/tests.txt passes on this tree with the job
checker, and none is a known failure. The figures below come from runs of
tools/run_tests.sh (seed 1):

===================== ======= ==================================================
test                  build   result
===================== ======= ==================================================
full_latency_window   full    K = 260 on the syndrome found, last merge at
                              T_L + 8,911, and T_L + 8,942 with K = N_OSD.
                              Complete with the cutoff one cycle after the last
                              merge, partial on it, complete at D = 9,216,
                              release error 0, three syndromes against raw xor K
rate_window           full    6 windows at one per 10,240 cycles with D = 9,216
                              and table writes into the other bank: no
                              rejection, six complete sweeps, release error 0,
                              six syndromes against raw xor K, 111 s build
                              included
window_large_delay    small   P = 524 and D = 1,112: two busy rejections and
                              four of reason 14, then 8 windows at P = 571 with
                              no rejection, 12 syndromes checked
window_large_delay    layout  P = 748 and D = 1,560, the same counts
window_cut_grant      small,  Y with status 0 when W is cut off in E + 1 and
                      layout, status 4 in E + 2 and E + 3, 0 iterations each
                      full    time, release error 0
window_cut_grant_iter small,  Y with k + 1 iterations when W is cut off in E + 1
                      layout, and k in E + 2 and E + 3, for k = 0 to I - 1 with
                      full    I = 2 and 3. The corrections of k and k + 1
                              passes differ in all 15 rounds, release error 0
===================== ======= ==================================================

Both tests were also run on a scratch copy of this tree with the sequencer
as it was before the grant rule was mended, which started Y in the cutoff
cycle of W. There both fail on every build in the rounds with W cut off in
E + 2 and in no other round. window_cut_grant sees Y's header with status 0
instead of 4, and RELEASED0 and RELEASED4 one off. window_cut_grant_iter sees
Y with k + 1 iterations and the correction of iteration k + 1 in each of its
five such rounds. The job checker reports a BP grant out of admission order
and a busy BP engine in each of those rounds.

Mixed disturbances
------------------

The directed tests place one disturbance at a time, mostly on one seed. The
mixed test (dv/tb/lbo_tb_test_mixed.sv) runs the traffic of random and lets
time-base steps, flushes, bank switches, lost beats, resets and injected RAM
errors fall on jobs in every phase, and on each other. Bank 1 holds the
build's default code and bank 0 the second code of bring_up_two_banks, both
valid. The time base is first
moved to 2^40, so that backward steps cannot wrap it.

The test sends 40 frames. Each is made for the code of the active bank, or of
either bank while a switch is pending, with the syndrome mix of random plus
errors of weight 7 to N/4 + 7, which BP rarely corrects. Lag, beat gaps, gaps
between frames and the random D follow random. In the background the inactive
bank is rewritten with its own contents whenever it is unlocked (no switch
pending, no job of that bank unreleased, and more than N_MAX/64 + N_MAX/8 +
100 cycles since its last header), and counters are read with random delays.
The error records are read back and checked after every frame, so that the
16-entry FIFO does not fill.

Events
~~~~~~

Every event kind has one thread, which takes its requests in turn. A kind with
rate k gets k x JOBS / 100 events, each requested right after a frame drawn at
random, and resets only after one of the first three quarters of the frames,
so that the checks at the end see traffic since the last reset. The rates are
plusargs:

===================== ======= =================================================
plusarg               default event
===================== ======= =================================================
``+JOBS``             40      frames sent
``+MIX_STEP_FORWARD`` 10      the time base jumps 1 to 64 or 1,000 to 100,000
                              cycles ahead
``+MIX_STEP_BACK``    10      the same jump back
``+MIX_FLUSH``        10      a CTRL write with FLUSH set and ENABLE unchanged
``+MIX_SWITCH``       10      SWITCH_LO, SWITCH_HI and SWITCH_ARM with B aimed,
                              so that frames captured before and after B are
                              in flight together
``+MIX_TREADY``       15      TREADY low for one cycle, or for 2 to 6 cycles
``+MIX_RESET``        10      i_rst_n low for 1 to 8 cycles, then both banks
                              marked valid (bank 0 active), D, IRQ_ENABLE of
                              0x9f and ENABLE written again
``+MIX_INJECT``       50      MEM_INJECT armed for a random RAM, chunk and one
                              or two bits, aimed at a write that a job reads
                              (see Error injection)
``+MIX_STOP``         10      two jobs of the event's own, stopped by a flush
                              or a step and by the cutoff close to a
                              column-store write (see Stops at column-store
                              writes)
``+MIX_CUT_GRANT``    5       three jobs of the event's own, a window job cut
                              off around the cycle its BP would start with a
                              plain job waiting behind it (see Cutoffs at a
                              BP grant)
``+MIX_WINDOW``       70      PARAM3 loads without SOFT that also set WINDOW,
                              per 100 (not an event kind)
===================== ======= =================================================

The defaults give each kind 4 events in a run of 40 frames, TREADY 6,
injections 20 and the grant event 2.
Three events in four are aimed: the thread draws one of the eight phases
below and asks the reference model for the first cycle, up to 4,000 cycles
ahead, in which some job in flight is in that phase, and aims at a random cycle
of that window. While no job reaches the phase it asks again every 50 cycles,
up to 60 times. An aim that a step or another event has spoilt by the time the
event is due is made again. The other events, and aims that find no window,
land at a random cycle up to 1,500 cycles ahead. A flush write is offered two
cycles before its flush cycle, so it lands late when the control port is
busy. A switch holds back the table writes from before its arm until 40 cycles
after it has retired or been resolved, because a frame in the step cycle that
resolves a switch can still bind to the old bank.

Adding a kind takes an enum value, a rate plusarg and one branch of
``perform``. The kinds that land on phases come first and are counted by
MIX_KINDS, and MIX_EVENTS counts them all.

Bank 0 starts with ERASE set, a random ERASE_LLR, ASCHED at random and a
random ALPHA table. Half of the background passes also write a new PARAM2 to
the inactive bank, mostly of the other kind than the active bank's (ERASE,
ASCHED or both against plain), with the ALPHA table written first when ASCHED
is set. Frames for an ERASE bank carry a map: all columns one time in ten,
none one time in ten, else a random set, with the syndrome of an error inside
the map three times in ten. A switch between banks of different kinds lets
jobs of both in flight, and a reset leaves both banks plain until the next
pass. The test prints ``params2_loads``, ``mixed_switches`` (switches armed
between banks of different kinds) and ``erase_frames``.

Bank 0 also gets a PARAM3 with SOFT, OSD_E or both (ORDER 0 to 4), and half
of the runs select bank 0 before the traffic starts. Half of the background
passes write a new PARAM3 to the inactive bank: SOFT, OSD_E and ORDER at
random, with both features off one time in four. A switch then goes between a
soft and a hard bank, or between the two sweep modes, with jobs of both in
flight. Frames for a SOFT bank are soft frames whose readout values carry the
signs of the syndrome with magnitudes drawn from 0 to 128 (-128 for 128),
except up to M/8 checks drawn at random, which read the other sign with a
reliability of 1 to 12, as measurement errors. One frame in 50
carries kind bits that differ from its bank's, and is rejected as a framing
error. The test also prints ``params3_loads``, ``soft_frames`` and
``kind_faults``. The frame tallies count since the last reset.

One run in three gives bank 0 LAYERS at random with CLUSTER and random
boundaries. Half of the background PARAM3 passes set LAYERS (G from 2 to 8)
after a PARAM4 of random non-decreasing boundaries, up to M three times in
four and up to 511 otherwise, and one time in three CLUSTER in place of OSD_E.
One such pass in eight first sends a word that must be refused (a decreasing
PARAM4, or PARAM3 with CLUSTER and OSD_E) and checks SLVERR. D is two cycles
longer than the flooding full D, so a cluster sweep also completes. The test
also prints ``layered_loads``, ``cluster_loads`` and ``param_refusals``, and
each event also lands on a job of a layered bank and of a cluster bank
(``c_KIND_on_layered``, ``c_KIND_on_cluster``).

Bank 0 also gets WINDOW at the bring-up in seven runs in ten of those
without SOFT, after a PARAM5 with NC from 1 to N_MAX and SH from 0 to M_MAX,
so that NC is often above N. The background PARAM3 passes set WINDOW at the
same rate, after such a PARAM5, and a pass that sets it is followed by a
switch to that bank half of the time. A refused word is now and then PARAM3
with SOFT and WINDOW, or PARAM5 with NC = 0 or SH = M_MAX + 1. A frame for a
window bank carries START three times in four while the model's chain is
broken and one time in ten while it holds, and one frame in 60 for a plain
bank carries START, which is a framing error. Flushes, steps, resets and
rejections then break chains at random, and the windows after them are
refused with reason 14 until a START. The REJECT bit of IRQ_STATUS counts
reason 14 too. The test prints ``window_loads``, ``start_frames``,
``start_on_plain``, ``window_packets``, ``carry_checks`` and
``reason14_since_reset``.

The cover module also counts these chain events, from the scoreboard's
tallies, as ``c_chain_EVENT`` in lbo_tb_cover_mixed.sv and
``landed_chain_EVENT`` in the test's output (``chain_bins_hit`` of 7):

============ ==================================================================
event        when
============ ==================================================================
start        a START job admitted
mend         a START job admitted after a reason-14 rejection since the last
             START
reject14     a window frame refused with reason 14
reject       a window frame rejected with reason 1 to 7, which breaks the
             chain
behind       a window job admitted while another window job holds a slot or
             is on the port
void         a window packet whose check the model voids
cut_waiting  a window job released with status 4 and 0 iterations, cut off
             before its BP
============ ==================================================================

Each event also lands on the kinds of the jobs in flight: a job of an ERASE
bank, of an ASCHED bank, of a SOFT bank and of an OSD_E bank, including a
packet on the port. These are the cover points ``c_KIND_on_erase``,
``c_KIND_on_asched``, ``c_KIND_on_soft`` and ``c_KIND_on_osde`` of
lbo_tb_cover_mixed.sv, seven kinds by four, printed as
``landed_KIND_on_erase``, ``_on_asched``, ``_on_soft`` and ``_on_osde`` with
``job_kind_bins_hit`` of 28. Jobs of window banks add ``c_KIND_on_window``,
and with layered, cluster and large banks the test now reports 56 job-kind
bins. A reset, a step or a flush lands on the kinds
of the cycle before it, because the jobs it removes are gone when the cover
module samples. On the 1.2 RTL, before soft and OSD_E banks were added, the
11 CI seeds hit 0 to 10 of the 14 bins each, and small seeds 8 to 60 hit every
one of them, each in 10 to 37 seeds.

Error injection
~~~~~~~~~~~~~~~

Each injection picks one of the four RAMs and either one flipped bit (a data
bit 0 to 31 or, one time in four, a check bit) or two (the same plus a check
bit), so about half are CEs and half UEs. Bits 0 to 31 are data bits in every
chunk of the small and layout builds.

* Schedule, dense image and adjacency table: the target is a counted chunk of
  the code's tables (a slot below L and a word below SW + N_MAX/64, a column
  below N and a chunk below M/64, an adjacency column below N) in the inactive
  bank, written while that bank is unlocked. Half the arms are stored by a
  rewrite of the same unit with the same data, aimed like the other events
  about 16 cycles ahead, and half by the next background pass. The bank is
  then kept from background rewrites until a header of that bank has left,
  because the next pass would clean the word before any job reads it. Half of
  these injections are followed at once by a bank switch to that bank, which
  the cover module counts with the switches. A reset also makes bank 0
  active.
* Column store: the arm takes effect past the handover of the last admitted
  job and before its last column-store write, at a random point up to 20
  cycles ahead of one of its words, with new frames held back until the arm
  has taken effect. The model cannot place an arm while an earlier job still
  has column-store writes to come, and these conditions rule that out. After
  100 tries without such a window (a try every 40 cycles) the arm is also made
  while no job is in flight, and lands in the next job that reaches the
  elimination. No other MEM_INJECT write is made until the arm is taken or
  cleared, or until the frames have ended and no job is in flight.

A reset disarms an injection that is still armed, and a flush, step or
cutoff drops an act of a job as the specification gives. The model predicts
every outcome of each. The test counts the arms that a reset cleared, but not
the acts that a flush, step or cutoff dropped.

Stops at column-store writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The elimination writes full column-store word w in ``E0 - N' - 17 + k`` and a
last part word in ``E0 - 18``, and a word whose write cycle is at or after the
cutoff, or in or after a flush cycle of the job, is not written. An armed
injection disarms only at a stored write, so a stop a cycle or two before a
write shows at once whether the word was written. The random events seldom
land there while a column-store injection is armed, and the stop event aims
at it. It takes the step, table and frame locks, so that no other step, table
write, switch or frame comes while it runs, and then:

* waits until the model has no job in flight and sends a frame for the active
  bank with the full D. The syndrome is a random one or that of 7 to N/4 + 7
  errors, with the bank's erasure map or readout values, and START on a window
  bank. The model gives the write cycle of each word.
* picks a word and arms MEM_INJECT for the column store, with a random chunk
  and bits drawn as for the inject event. The arm takes effect at once for
  word 0, and otherwise in the write cycle of the word before, which it does
  not take, so the word picked is the next write it can take.
* stops the job by a software flush or a time-base step (1 to 64 or 1,000 to
  100,000 cycles either way, as the step events) whose flush cycle is the
  word's write cycle plus an offset from -3 to +1. Eight cycles later it
  compares both captures, IRQ_STATUS bits 8 and 9 and MEM_INJECT's ARM and
  DONE with the model.
* waits until no job is in flight, sends the same frame again with D set so
  that the cutoff R - 8 falls at such an offset from a write of a word picked
  the same way, and arms for that word. Both jobs start on free engines, so
  the second writes each word at the same cycle after its decision beat as the
  first. The test confirms this by the first cycle in which the model shows
  each job in the elimination. The registers are compared once no job is in
  flight, because the adjacency act at the end of the job's H.e check could
  otherwise fall between the reads of a capture's INFO and ADDR.

The part word is picked one time in three where the job has one (N <= N_OSD
and N minus the rank not a multiple of 8), and a random full word otherwise.
On a bank with N above N_OSD only the first (N_OSD - M)/8 words count as full,
and none as part. A word after word 0 needs room after the write of the word
before it, because the arm's register write comes first: 4 cycles less the
offset for a flush, 6 less the offset for a step and 1 for a cutoff. Without
that room word 0 is taken. The offsets of each of the two jobs are dealt from
a shuffled deck of all five, so that five events cover every offset.

A first job that writes no word is flushed at once, and so is one whose load
reads a dense UE (a UE act at E0). The elimination of such a job works on a
column whose contents the specification does not give, while the model places
the writes as for the stored column. The event then tries again 500 to 1,500
cycles later, up to four times, because a UE in the tables of the active bank
hits every job of that bank until the bank has been switched out and
rewritten.

The outcome is checked through the model, as for every event. A word that is
not written takes no injection, so MEM_INJECT keeps ARM and the next job that
writes the column store takes it, with the CE or UE that this gives. The
second job's word 0 does so when the first job's stop dropped the word aimed
at and the second aims at a later word. An arm that the event leaves in force
goes to the next job of the traffic that writes the column store, and the
inject event makes no MEM_INJECT write until then (or until the frames have
ended and no job is in flight), because the model cannot place a new arm while
an earlier job has column-store writes to come. The flushes and steps of the
event also land in the flush and step bins of the phases.

A stop counts only where the model shows the injection in force for the word
and no reset came during the event. The test counts the stops by kind and by
word against the offset, and the cover module turns each count into a point:

====================== =======================================================
cover point            stop
====================== =======================================================
c_stop_flush_OFFSET    the software flush of the first job
c_stop_step_OFFSET     the time-base step of the first job
c_stop_cutoff_OFFSET   the cutoff of the second job
c_stop_full_OFFSET     any of them, on a full word
c_stop_part_OFFSET     any of them, on the part word
====================== =======================================================

OFFSET is ``before3``, ``before2``, ``before1``, ``on`` or ``after1`` for the
stop cycle less the write cycle from -3 to +1, so there are 25 points. The
test prints them as ``landed_stop_KIND_OFFSET`` with ``stop_bins_hit`` of 25,
``stop_frames`` (frames that the stop events sent) and ``stops_spoilt``
(stops that missed their bin, through a reset, another flush, an arm or a
stop write that came late, or a second job whose elimination moved).

Cutoffs at a BP grant
~~~~~~~~~~~~~~~~~~~~~

Both slots wait for the BP engine only behind a window job W that waits for
its predecessor's check end E. When W's cutoff c falls in the cycle in which
its BP would start, the grant at c does not happen and the job behind it may
start only from c + 1. The random traffic seldom puts a second job behind such
a W in time, and the grant event builds the case. It takes the step, table and
frame locks, as the stop event does, waits until the model has no job in
flight and then:

* makes the active bank a window bank and the other bank a plain one. A bank
  of the wrong kind gets its PARAM3 again with WINDOW changed (SOFT cleared,
  after a random PARAM5, where WINDOW is set), and a switch with D = 20 makes
  the window bank active where it is not.
* writes a D of at least 40 + L plus the beats of the three frames, drawn up
  to 40 above that or, half of the time, up to the full D, and arms a switch
  to the plain bank, both before the first frame, because D cannot be written
  while a switch is pending. Every time of the round is therefore planned
  from the fixed capture time of the first frame, with
  ``E = R + NB + ceil(N/8) + 7`` for a job whose check waits for no other.
* sends a window job P (START where the chain is broken, else one time in
  two) with one to three errors and, once the model confirms E, a window job W
  (START one time in four) decided 7 to 15 cycles, plus the beats of the third
  frame, before E, with its cutoff at E + 2 plus an offset of -1, 0 or +1.
  The offsets are dealt from a shuffled deck of all three.
* sends a plain job Y decided in E - 1, so that it is admitted in E + 1, with
  a capture time at or after the switch boundary B and W's capture before it.
  Y carries a zero syndrome, an empty erasure map on an ERASE bank and readout
  values of 64 to 127 on a SOFT bank, which BP solves at check pass 0. Its D
  puts its cutoff on that check pass (``c_Y = c + L + 8``), so a BP start one
  cycle early turns its status from BP hard decision into BP converged.

A round lands where the frames are admitted and decided in their planned
cycles, the model shows no BP in W's cutoff cycle, Y's BP from the cycle after
it and still in the cycle before Y's own cutoff, and no reset or flush came
before Y's release. The outcome is checked through the model, as for every
event. The test counts the landings by offset, and the cover module turns
each count into a point:

====================== =======================================================
cover point            W's cutoff less the cycle its BP would start
====================== =======================================================
c_cut_grant_before1    -1, so W is cut off before the engine could take it
c_cut_grant_on         0, the grant cycle itself
c_cut_grant_after1     +1, so W starts BP and is cut off a cycle later
====================== =======================================================

Y starts BP in the cycle after W's cutoff in all three. The test prints them
as ``landed_cut_grant_OFFSET`` with ``grant_bins_hit`` of 3, ``grant_frames``
(frames that the grant events sent) and ``grants_spoilt`` (events that found
no bank pair, missed a planned cycle or met a reset or a flush). The switches
of the event also land in the switch bins of the phases. A younger window job
would wait for W's own check end, so Y is always a plain job.

Checks
~~~~~~

The scoreboard and the job checker run as in every test: every header field,
data word and release cycle against the model, in-order exactly-once
delivery, H.e = s where the status says OSD ran or BP converged, and the cost
against OSD-0. After one frame in four, when no table burst is under way,
the test also compares MEM_CE, MEM_UE, both captures, IRQ_STATUS bits 8 and 9
and MEM_INJECT's ARM and DONE with the model, and clears the captures and
those IRQ bits half of those times. The model learns of a stored unit only at
its burst's response, so the check is skipped while a burst may be under way.
At the end the records, the counters, the memory registers and IRQ_STATUS are
compared with the tallies since the last reset (REJECT, OVERFLOW, HE_ERROR,
TIME_STEP, ERR_OVF and FLUSH, mask 0x9f), and o_irq with IRQ_STATUS and
IRQ_ENABLE. SW_DONE and SW_CANCEL are not checked here, because sw_done_irq and
switch_resolve_eve place them cycle by cycle.

Phases
~~~~~~

The phase of a job comes from the model's predicted cycles
(``lbo_model_phases``), never from the RTL. With the names of the
specification, a job admitted in A is in:

========= ===================================================================
phase     cycles
========= ===================================================================
wait      A + 1 to S - 1, and C_I + 1 to H - 1 (waiting for an engine)
bp        S to the check pass that converges, or to C_I
elim      H to E0 (sort, load, elimination and OSD-0)
sweep     E0 + 1 to the last merge E0 + 11 + G
cutoff    c to R - 1 (between cutoff and release)
release   R
packet    R + 1 to R + NB
check     Q to E (the H.e check)
done      decoded, before c (reported, not aimed)
========= ===================================================================

Phases before the cutoff end at c - 1. The cover module
(dv/tb/lbo_tb_cover_mixed.sv) takes the phases one and two cycles ahead at
every falling edge, so that a step, a flush or a reset is seen against the
jobs that it removes, and adds a header or data beat on the port in the
event's cycle. An event lands on the phases of every job in flight in its
cycle:

========== =================================================================
kind       cycle
========== =================================================================
step       the step cycle, forward when its time base is above its expected
           time
flush      the flush cycle
switch     the cycle the arm is applied, the active-bank change at B and the
           retirement at B + D, three landings
tready     every cycle with TREADY low
reset      the first reset cycle
inject     the cycle of the stored write that takes the injection (DONE
           set), as the model places it
========== =================================================================

The cover points are ``c_KIND_PHASE`` in lbo_tb_cover_mixed.sv (for example
``c_step_forward_sweep``), seven kinds by nine phases, each written out by a
macro because the coverage tool merges the points of a generate loop into
one. The test prints one line
``MEASURE mixed landed_KIND_PHASE COUNT`` per bin and ``bins_hit``, the number
of the 56 aimed bins (every phase but done) that it hit. An injection applied
while no job is in flight lands in no bin. The test also prints
``armed_RAM_single`` and ``armed_RAM_double`` for each RAM,
``injections_reset`` and ``inject_missed`` (injections that found no write to
aim at). make coverage counts these points with those of lbo_tb_cover.sv over
the CI seeds and 80 more (see Coverage), because a single seed hits only part
of the bins.

Runs
~~~~

CI runs small seeds 1 to 7 and 15 and layout seeds 1 to 3
(dv/tests/tests.txt).
``make test-mixed SEEDS=200`` runs seeds 1 to 200 outside CI (MIXED_BUILD
and MIXED_JOBS choose the build and the parallel runs), and prints every run
that did not pass, the bins no seed hit and the number of bins hit.

Measured by ``make test-mixed SEEDS=200`` on the small build with the final
testbench, error injection included, in 5 min 56 s with 3 parallel runs, and
again on the release RTL in 3 min 51 s with 8 parallel runs, which gave the
same counts and results. A
seed alone takes 2 to 5 s in the simulator, build included, on either build
(one run of tools/run_tests.sh, as make test runs it), so the 11 CI seeds add
well under a minute to make test.

* All 200 seeds passed. The RTL assertion a_retire_follows_step, which failed
  on seeds 15, 27 and 64 of the release 1.0 run after a one-cycle reset, has
  been fixed, and those seeds pass.
* The 200 seeds performed 800 events of each disturbance kind, 1,200 TREADY
  drops and 4,000 injections, every one armed (inject_missed 0): schedule 523
  single and 503 double, dense image 516 and 506, adjacency 469 and 488, and
  column store 509 and 486. Each of the eight RAM and bit-count classes was
  armed in 183 to 192 of the seeds. Resets cleared 231 injections that were
  still armed, and 795 headers carried the memory flag.
* The seeds admitted 6,992 jobs, of which 1,497 were flushed and 186 lost a
  beat (summed over the resets of each seed), with 1,788 time-base steps.
* Every one of the 56 aimed bins was hit, the least often inject on release
  (11 landings), inject on packet and inject on wait (15 each). Injections
  landed most often in elim (559), where every column-store write falls. A
  single seed hits 12 to 29 of the bins, 21 in the median.

With soft and OSD_E banks added, ``make test-mixed SEEDS=100 MIXED_JOBS=2``
on the small build with the final testbench passed on all 100 seeds and hit
all 91 bins, the done phase included. The rarest were inject on packet (5
seeds), flush on wait, inject on wait and step back on wait (6 each), and
among the job kinds tready on a SOFT job (18). A seed hits 0 to 24 of the 28
job-kind bins. The seeds sent 415 soft frames and 98 frames with wrong kind
bits, and armed 728 switches between banks of different kinds (tallies since
the last reset of each seed).

A 200-seed run on the release 1.3 RTL failed on seed 111, through a fault of
the scoreboard that release 1.2 brought in. The scoreboard kept the window in
which a released job may still lock its bank on the time base, so after a
backward step it stayed open for as many cycles as the step went back. A
background burst into the unlocked bank was then judged by its response, and
when a reset cut it, the units it had stored, which overwrote an injected
dense-image error, never reached the model. The window now counts cycles,
and ``make test-mixed SEEDS=200 MIXED_JOBS=3`` passes on all 200 seeds and
hits all 84 event and phase bins.

With layered and cluster banks added, ``make test-mixed SEEDS=200
MIXED_JOBS=3`` on the small build passed on all 200 seeds of the release RTL
in 27 min on a loaded machine and hit all 98 event and phase bins. The seeds
sent 4,653 packets, 1,194 erasure frames, 953 soft frames and 161 frames with
wrong kind bits, made 1,104 layered and 750 cluster PARAM3 loads and 287
refused PARAM3 and PARAM4 words, armed 1,538 switches between banks of
different kinds and 4,000 injections.

With the stop event added, ``make test-mixed SEEDS=200 MIXED_JOBS=2`` on the
small build passed on all 200 seeds in 8 min 22 s and hit all 200 event and
phase bins, the 25 stop bins among them. The 800 stop events sent 1,920 frames
and landed 1,386 stops, 689 cutoffs, 344 flushes and 353 steps, with each kind
at each offset 60 to 147 times. Of these, 1,264 fell on full words and 122 on
part words, the rarest bin being the part word two cycles before its write
(14 landings, in 14 seeds). Another 122 stops missed their bin. A seed hits 0
to 16 of the 25 stop bins, 13 in the median, and layout seeds 1 to 3 pass and
hit 12 to 14. The eleven CI seeds took 25 to 32 s with two parallel runs,
against 29 s for the test without the stop event. The 88 mixed seeds of make
coverage (the eight small CI seeds and 16 to 95), run alone with the script's
Verilator build, all passed and hit all 160 points of lbo_tb_cover_mixed.sv,
the rarest c_stop_part_on in 7 cycles.

With the grant event added, ``make test-mixed SEEDS=200 MIXED_JOBS=3`` on the
small build passed on all 200 seeds in 19 min 34 s on a loaded machine and hit
all 203 event and phase bins, the three grant bins among them. The 400 grant
events sent 1,136 frames and landed 359 rounds, 114 at offset -1, 120 at 0 and
125 at +1, each in as many seeds, and 41 missed their bin. The tree before the
event passed on all 200 seeds and hit all 200 bins in 14 min 2 s. The eleven CI
seeds pass with tools/run_tests.sh and land one or two rounds each. make
coverage was not run with the event.

To see that the event catches the fault that the grant mend removed, we ran it
in a scratch copy against the sequencer and job checker from before the mend,
which granted the younger job in W's cutoff cycle. ``make test-mixed SEEDS=50
MIXED_JOBS=3`` there failed on 28 of the 50 seeds, exactly those with a landing
at offset 0, and passed on the other 22. The scoreboard failed every one of
them, and no assertion fired:

* 27 seeds on Y's header, which carried status 0 (BP converged) where the
  model gives 4 (BP hard decision). On 13 of them the RELEASED0 and RELEASED4
  counters also differ at the end, and on 3 also MEM_CE.
* Seed 18 on Y's memory flag, its error records and the UE capture, because
  the early start let Y's BP read a schedule UE before its cutoff.

The test without the event passed on all 50 seeds against that RTL and hit all
200 bins.

Earlier runs of the test found these faults of the testbench and the model,
which are fixed:

* The model kept the update of K that it made at a window job's admission when
  a column-store arm planned that job again. A UE that turned the job's sweep
  result into its OSD-0 fallback then left the next window job decoding with
  the old K, while the block used the K of the released correction (small
  seeds 3 and 16, once the grant event had changed their random draws).

* The scoreboard gave a memory-error register write taken in a step cycle a
  time already on the new time base, which the model's move onto that base
  shifted a second time. An injection armed in a step cycle therefore never
  reached its write in the model, while the block stored it and reported
  the CE (seeds 48 and 50 of the first 200-seed run on the 1.4 RTL). The
  write now takes the flush cycle on the old base.
* The same run failed on four seeds through new RTL assertions of the
  labeller and the elimination that judged a one-cycle reset across it. Their
  antecedents now repeat the reset, as a_retire_follows_step does.

* The model flushed a job whose header had been sent when a backward step put
  that job's release time, on the old time base, past the next flush.
* The OSD-0 cost check of the scoreboard used syndrome bits at or above M,
  which a frame made for the other bank's code can carry and the block
  ignores.
* The control and table masters waited for a response that a reset had lost,
  when the reset fell in one of their random pauses, and a read cut by reset
  dropped the valid of a write in flight.
* The job checker's concurrent checks ran in the tick after a one-cycle reset,
  against slots that the block clears only at the end of that cycle. They now
  wait one cycle more. The formal properties are unchanged.

Runs with error injection found six more, all fixed before the run above:

* The model placed a released job's adjacency act only when a later call
  reached its release time, so a record read soon after the check was not
  yet predicted. The record check now hands the model its read time.
* After a backward step the model compared reports, injections and capture
  clears on the old time base with reads on the new one. It now moves them
  with the step, and records keep the time base they were written with.
* An adjacency act in the step cycle itself recorded the new time base
  instead of the one before the step.
* A table burst cut by reset stored units that the model never learned of.
* The stored units of a burst whose response came after a step reached the
  model on the old time base.
* The test compared the memory registers while a burst was under way, before
  the model knew of its stored units.

With window banks added, small seeds 1 to 20 ran with tools/run_tests.sh
(two parallel runs, as ``make test-mixed SEEDS=20 MIXED_JOBS=2`` runs them)
against a scratch tree that merges this one with the window-bank RTL. Seven
passed (2, 6, 7, 9, 11, 12 and 15). The scoreboard passed on 19 of them, and
the others failed on the job checker's missing carry wait (seeds 4, 5, 13,
14, 18, 19 and 20), on a_taken_kept after a one-cycle reset (3, 4, 8, 10, 14,
16, 17 and 18) and, on seed 1, on the model's chain after a voided START
check (see Known issues). The 20 seeds hit 171 of the 175 event and phase
bins, every window and chain bin among them, and missed only large_flush_check
and large_inject_sweep, _packet and _release. They loaded WINDOW 51 times,
sent 40 START frames and 8 START frames to plain banks, and checked 24 window
syndromes against raw xor K, with 12 reason-14 rejections, 17 other
rejections of window frames and 4 voided window checks. Layout seeds 1 to 3
failed there: seed 1 on a window that the RTL refuses with reason 14 and the
model admits (not traced), seeds 2 and 3 on a_taken_kept and seed 3 also on
the job checker.

The layout build ran seeds 1 to 3 with the final testbench, all passing, and
was not run on 200 seeds. Every small test of dv/tests/tests.txt, the eight
mixed seeds among them, also passes in the Verilator build of make coverage
(see Coverage).

Design review findings
----------------------

====== ======================================== ================================
id     tests or runs                            cover points
====== ======================================== ================================
R1     close_jobs                               c_both_slots
R2     d_below_worst                            c_reject6_late, c_d_below_worst
R3     full_latency (full build only)           none
R4     make synth                               none
R5     bank_switch                              c_arm_in_flight, c_reject6_late
R6     time_step, step_before_release,          c_flush8_time_step,
       step_at_cutoff, step_late_window,        c_step_on_cutoff,
       reject_reasons                           c_step_late, c_reject4_future
R7     cutoff_race                              c_cut_on_convergence,
                                                c_cut_on_handover,
                                                c_cut_on_engine_finish
R8     reject_reasons                           c_reject2_bank_invalid
R9     smaller_code, gf2_elim                   none
R10    close_jobs                               c_both_slots
R11    make pnr                                 none
S1     overflow                                 c_lost_header, c_lost_first_data
S2     bank_switch, arm_expected_time           c_arm_in_flight
S3     switch_step                              c_step_while_pending
S4     time_step, sw_flush, step_at_release,    c_step_after_header,
       step_mid_packet, flush_at_release        c_step_on_header,
                                                c_step_on_data_beat,
                                                c_flush_after_header,
                                                c_flush_on_header
S5     bank_switch                              c_reject6_late
E1     mem_single_double, mem_dense_paths,      c_mem_flag_bp, c_mem_flag_osd
       mem_cstore_groups
E2     mem_sched_two_banks, mem_dense_paths     c_both_banks, c_mem_flag_bp
E3     mem_cutoff_mark, mem_cstore_groups       c_mem_flag_osd
E4     mem_unused_chunks, mem_cstore_groups     none
E5     mem_record_flood                         c_mem_flag_bp
E6     mem_adj_check                            c_mem_adj_void
E7     mem_inject_switch, mem_inject_traffic,   none
       mem_registers, mem_inject_rules,
       mem_arm_on_write, mem_reset
E8     mem_same_cycle, mem_first_event          none
E9     make pnr, make elab, ecc unit test       none
E10    specification only                       none
U1     make synth-unit UNIT=lbo_cluster_label,  none
       make synth, cluster_label unit test
U2     cluster_past_kstar, cluster_label unit   none
       test, make test-model
U3     cluster_many, cluster_label unit test,   c_cluster_shared_id
       make test-model
U4     cluster_vs_cs, cluster_ties              c_cluster_cs_kept
U5     full_latency_layered, make lfr           none
U6     param4_errors, layered_empty             c_param4_slverr,
                                                c_layered_empty_pass
U7     cluster_label_ue, cluster_ue             c_cluster_label_ue
V1     window_flush_survivor,                   c_flush_on_window
       window_flush_admit
V2     window_large_delay                       c_chain_reject, c_chain_mend
V3     make pnr, every layout row of make test  none
V4     window_check_ue                          c_chain_void
V5     window_param5_reset                      none
====== ======================================== ================================

Cover points
------------

The cover points are concurrent cover properties in lbo_tb_cover.sv, bound
into the testbench. They are sampled from the ports and from the scoreboard's
transactions, never from RTL signals. Each cycle's events are set at the
falling clock edge, when the scoreboard has handled the cycle, and each
property counts the cycles in which its event occurred.

========================== ====================================================
cover point                event
========================== ====================================================
c_status0_* .. c_status5_* a correction header with that status code
c_reject1_* .. c_reject7_* a frame rejected with that reason
c_flush8_time_step         a job flushed by a time-base discontinuity
c_flush9_software          a job flushed by a software flush
c_lost_header              a correction header offered with TREADY low
c_lost_first_data          data beat 1 offered with TREADY low
c_lost_last                the TLAST beat offered with TREADY low
c_cut_on_convergence       a job alone in the block whose cutoff falls on the
                           check pass at which the model's BP converges
c_cut_on_handover          the same, cutoff on the handover to OSD
c_cut_on_engine_finish     the same, cutoff on the last merge of the sweep
c_cut_in_bp, _osd, _sweep  a job alone in the block cut off during BP, between
                           handover and OSD-0, or during the sweep
c_cut_after_sweep          a job alone in the block that completes
c_converged_last_iteration status 0 with iterations equal to the bank's I
c_zero_syndrome            a released job whose syndrome is 0 on rows below M
c_flat_priors              an OSD status from a code whose priors are equal
c_rank_below_m             an OSD status with rank below the bank's M
c_lambda_above_k           an OSD-CS or OSD-0 status with lambda above
                           N' - rank
c_d_below_worst            a job admitted with R - 8 no later than the last
                           merge of a job alone in the block
c_both_slots               a job admitted while another is unreleased
c_both_banks               a job admitted while one of the other bank is
                           unreleased
c_arm_in_flight            a bank switch armed with a job unreleased
c_step_before_header       a time-base step that flushes a job
c_step_after_header        a time-base step while a released job is still in
                           its packet or H.e check
c_step_while_pending       a time-base step while a bank switch is pending
c_flush_after_header       a software flush while a released job is still in
                           its packet or H.e check
c_step_on_header           a step cycle in which a header is on the port
c_step_on_data_beat        a step cycle in which a data beat is on the port
c_step_on_cutoff           a step cycle whose expected time is the cutoff of an
                           admitted job
c_step_onto_r_minus_1      a step whose time base is R - 1 of an admitted job
c_step_late                a frame made late by a step in the cycle after its
                           decision beat
c_flush_on_header          a software flush whose flush cycle sends a header
c_mem_flag_bp              a header with the memory flag and status BP hard
                           decision
c_mem_flag_osd             a header with the memory flag and status OSD-CS
                           partial or OSD-0
c_mem_adj_void             a packet whose H.e check the model voids
c_erase_admitted           a frame admitted on an ERASE bank
c_erase_osd                an OSD status of a job with at least one erased
                           column
c_erase_converged_iter0    status 0 at iteration 0 with a column erased
c_erase_fallback_iter0     status 4 at iteration 0 with a column erased
c_erase_all_columns        a job with every column erased
c_erase_map_above_n        a map with bits of columns at or above N
c_erase_map_on_plain       a map's worth of beats after the last syndrome beat
                           of a plain bank
c_erase_map_missing        TLAST on the last syndrome beat of an ERASE bank
c_erase_reject_busy        a frame of an ERASE bank rejected as busy
c_erase_reject_late        a frame of an ERASE bank rejected as late
c_erase_plain_in_flight    a job admitted while a job of the other bank is
                           unreleased, one bank with ERASE set and one without
c_asched_job               a job of an ASCHED bank released after at least one
                           variable pass
c_alpha_slverr             an ALPHA unit refused for its range or strobe
c_params2_locked           a PARAM2 or ALPHA burst refused by the lock
c_soft_status0_* ..        a correction header with that status code, of a job
c_soft_status5_*           bound to a SOFT bank
c_soft_flips_bp            a soft packet with a flip set, status 0 or 4
c_soft_flips_osd           a soft packet with a flip set, status 1, 2, 3 or 5
c_kind_B_bank_F_frame      a frame rejected as framing whose kind F (plain,
                           soft, map or soft_map) differs from the kind B of
                           its bound bank, one point for each of the 12
                           pairings
c_osde_order0 .. _order4   status 1, 2 or 3 from an OSD_E bank of that ORDER
c_osde_empty               status 1 with scored 1 from an OSD_E bank
c_osde_winner1 .. _winner4 status 1 from an OSD_E bank whose correction flips
                           that many non-pivot columns (hard jobs only)
c_osde_cut_weight1 ..      status 2 from an OSD_E bank whose last merged group
c_osde_cut_weight4         has that weight, found from scored and rank
c_layered_g2 ..            a header of a job of a bank with that G
c_layered_g8
c_layered_empty_pass       a header of a layered job that completed a pass of
                           an empty layer
c_layered_converged_late_  status 0 after k >= 1 passes with pass k - 1 of a
layer                      layer other than 0
c_layered_last_pass        status 0 with iterations equal to the bank's I, on a
                           layered bank
c_layered_cutoff           status 4 after at least one pass, on a layered bank
c_param4_slverr            a PARAM4 unit refused for a decreasing boundary
c_param3_cluster_slverr    a PARAM3 unit refused for CLUSTER with OSD_E
c_cluster_empty_region     status 1 on a cluster bank with k* = 0, from the
                           model's cluster probe
c_cluster_shared_id        status 1 on a cluster bank where a component found
                           every id live and joined cluster 7
c_cluster_combined         status 1 on a cluster bank, without the memory
                           flag, whose result is the combination
c_cluster_cs_kept          status 1 on a cluster bank where a cluster improved
                           and the OSD-CS best is the result
c_cluster_label_ue         status 1 with the memory flag on a cluster bank
                           without WINDOW, which only a UE in the labelling
                           gives
c_large_osd                status 1, 2 or 3 of a bank with N above N_OSD
c_large_span_h_only        status 5 of a hard job on a bank with N above
                           N_OSD whose syndrome lies in the span of H, found
                           by the testbench's own elimination
c_large_sort_tie           an OSD status of a bank with N above N_OSD whose
                           sorted positions N_OSD - 1 and N_OSD have equal
                           bins, from the model's posteriors after pass I
c_large_cut_in_sort        a job alone in the block, of a bank with N above
                           N_OSD, cut off after the handover and before the
                           last cycle of its sort
c_schedule_l_max           a header of a job that ran at least one pass on a
                           bank with L = L_MAX
c_erase_max_beats          a frame admitted on an ERASE bank whose map has the
                           build's largest beat count, ceil(N_MAX/64)
c_packet_max_beats         a correction beat accepted with beat index
                           ceil(N_MAX/64), the last data beat of the build's
                           longest packet
========================== ====================================================

Phase times for the cutoff points use the specification's formulas for a job
that finds both engines free. The packet and H.e check window of a release is
taken as NB + ceil(N/8) + 7 cycles from its header. In the small build a
packet has at most two data beats, as in the layout build, so a lost beat
between the first and the last needs the full build. Its overflow tests
(large_packets among them) are not measured for coverage.

Coverage
--------

``make coverage`` runs tools/coverage.sh. It builds the top-level testbench
and each unit testbench once in Verilator for the small build, with line
coverage (which includes Verilator's branch points), the cover properties and
assertions on, and from a random initial state. It runs every small-build line
of both test lists, merges the data of the tests that pass with
verilator_coverage, and reports the files under rtl/ only:

* A line counts when a line or branch point spans it, and is hit when any of
  those points counted, in any instance.
* A branch is one arm of an if, of a conditional operator or one case item.
* The exclusions in dv/tests/coverage_waivers.txt each name a line range, the
  text on its first line and a reason. A waiver whose text has moved away or
  that matches no point fails the run.
* The cover points are those of lbo_tb_cover.sv and lbo_tb_cover_mixed.sv,
  each reported under its file. A point that cannot be hit is waived in the
  same file by the cover file's path, the word ``point``, the point's name and
  a reason. A waiver of a point that is hit or does not exist fails the run.

One seed of the mixed test lands on a part of its 163 cover points, and the
rarest bins (an injection on a packet or on a waiting job) landed in 2 and 3
of the first 45 small seeds in the simulator. The script therefore runs the
mixed test on 80 further seeds, from the one after the highest listed seed
(MIXED_SEEDS changes the count). Their runs count like the listed ones.

The run fails below 90 % of lines or of branches in total, when a cover point
is unhit, when a test fails that is not a known failure, or when a build,
the merge or the report cannot run. A failing test's data is not merged.
Annotated sources are left in build/coverage/annotated.

Exclusions
~~~~~~~~~~

We exclude only code that cannot run in the measured build: case items of
state enums that every value already names, constant functions that only set
parameters, a longer evaluator padding chain, the one-unit arm of the schedule
slot decode (no build has one unit per slot), and one branch arm that
Verilator does not count because the arm is a ``return``. The waiver file
gives the reason for each.

Results
~~~~~~~

Release 1.4, measured by ``make ci`` on a clean clone, hit every line (2,677)
and branch (846) with 93 points excluded, and all 218 cover points, over 239
small-build runs.

For the large-matrix change we ran ``OUT=build/coverage bash
tools/coverage.sh 3`` once on the shared tree, with the small build at
N_MAX 128, M_MAX 32, N_OSD 64 and L_MAX 24. The RTL it measured is the RTL of
the change as committed. It took 2,395 s on a loaded machine (the top-level
build alone about 22 minutes) and queued 247 runs: 161 small-build top-level
tests, 6 unit runs and 80 extra mixed seeds. Of these, 245 passed and were
merged. Two did not count:

* The bp unit testbench did not finish building. At that time its job task
  compiled to one C++ function of about 330,000 lines, which had taken 19
  minutes of CPU time at -O1 when we stopped it. The testbench has since
  been restructured and its coverage build takes about a minute.
* ctl_write_order was added to the test list after the top-level testbench
  had been compiled, so that build did not know the test.

That run's report gave 2764/2764 lines and 876/877 branches (99.9 %) with 87
points excluded. The arm not hit is the ``'0`` arm of ``SCHED_CHUNKS == 1``
in lbo_tbl_axi.sv, which no build can take, and it is now waived. We then
built the bp unit testbench (68 s) and the top-level testbench (208 s) of the
current tree with the script's options. We ran bp on seeds 1 and 2, and
ctl_write_order, delay_limit and the seven small-build large-matrix tests on
seed 1, and every one passed. Their data merged with that of the run, under the
script's report and the current waiver file, gives:

========================== ================== ==================
file                       lines              branches
========================== ================== ==================
34 files under rtl/        2763/2763, 100 %   875/875, 100 %
========================== ================== ==================

Ninety points are excluded. All 241 cover points are hit, the 120 of
lbo_tb_cover.sv and the 121 of lbo_tb_cover_mixed.sv. Among them are the seven
points of large banks in lbo_tb_cover.sv and the sixteen of large banks in the
mixed test. The new points were hit in these counts of cycles:

========================== =======
cover point                hits
========================== =======
c_large_osd                356
c_large_span_h_only        33
c_large_sort_tie           346
c_large_cut_in_sort        26
c_schedule_l_max           4
c_erase_max_beats          250
c_packet_max_beats         1285
========================== =======

Not measured: the layout and full builds (the tests of those builds run in
``make test`` only), and code that only those builds reach.

Repeated code
-------------

Before a change to dv/ lands, we list the places in dv/ that share six or
more lines with the ``duplicates`` command and fold every repeat of test or
model logic into one task, function or helper. The pairs left share
declarations or connection lists, not logic, and are kept for these reasons:

* Interface signal lists. The syndrome and correction interfaces carry the
  same AXI4-Stream signals, and the control, table and monitor interfaces use
  the same AXI channel names. Each interface has its own clocking block, which
  drives only what its bus-functional model owns.
* Port connections of one checker in two harnesses. lbo_job_bind.sv connects
  lbo_job_checker to the nets of lbo_top, and lbo_job_formal.sv connects it to
  the units of the formal harness, which has no lbo_top.
* Declarations and port lists. The unit testbenches, the formal harnesses and
  the gate-level reset testbench declare the signals of the unit they drive
  and connect them by name, and the locals of a test task are declared in
  that task.
* Named cover points. lbo_tb_cover.sv has one cover property for each status
  code, rejection reason and event, so that each is reported by its name.
* Test loops of the same shape. Tests that send two frames of one syndrome in a
  loop (mem_both_slots and mem_flush_act, for example) differ in their timing
  and their checks.

Four pairs keep runs that are identical line for line:

====================================== =========================================
pair                                   reason
====================================== =========================================
lbo_tb_cor_if.sv and lbo_tb_syn_if.sv  interface signal list
lbo_job_bind.sv and lbo_job_formal.sv  port connections of lbo_job_checker
lbo_tb_test.sv with itself             openings of the step, flush and reset
                                       tests (locals for the case, the frames,
                                       D and the release time, then the
                                       bring-up call)
lbo_model.c with itself                table_events and sched_pass_events
                                       clear both events and walk the planted
                                       faults in the same way, and differ in
                                       the order key and in which faults count
====================================== =========================================

With these, ``duplicates --repo dv`` lists 77 pairs, 73 of them by shape
alone and 40 of those marked boilerplate.

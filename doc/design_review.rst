Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. They worked concrete cases through
it and reported the faults they could show. A second reading of the plan
against the requirements added the cases S1 to S5. Each row gives the failing
case, its severity, the fix now in the specification, and the test or run that
covers it (top-level tests are named as in dv/tests/tests.txt).

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - D = 3,072, job 1 captured at 0 and job 2 at 60 with a slot free. A
       spacing rule of the previous R plus a long lead rejected job 2,
       although only busy slots or a passed release may reject.
     - serious
     - The egress gathers beats in the last 8 cycles before R and checks H.e
       after release, so the only spacing rule is the packet length
       (collision).
     - close_jobs
   * - R2
     - D = 100, below the worst case. A late threshold of the lead plus a
       margin (136 cycles) rejected every frame instead of sending the best
       result so far.
     - serious
     - The late threshold is R < T_L + 16.
     - d_below_worst
   * - R3
     - The sort's permutation table went behind the RAM wrapper as a one-port
       macro, so eight placements per cycle took about 588 cycles and the
       latency passed 3,072.
     - serious
     - The permutation table is a flop register file with eight write ports.
       The sort takes N_MAX/4 + 16 cycles (144 at full size).
     - full_latency (E0 formula checked against the model)
   * - R4
     - The elimination loop (one-hot fan-out, pivot-bit select, XOR and a
       256-row find-first) was about 22 gate levels, over 2.6 ns.
     - serious
     - The row operation lands a cycle later, only the next column is
       forwarded, the find-first runs for both values of the pivot row's bit,
       and the array fan-out uses its own copy of the one-hot register.
     - make synth (full-size timing)
   * - R5
     - A bank switch at B = 100,000 with D = 3,072. The old bank unlocked,
       software rewrote it and raised D, and a late frame captured before B
       was admitted and decoded with a half-written bank.
     - serious
     - Arming fixes the retire time B + D. D cannot change and no second
       switch can be armed before it. After it, B stays as a floor and any
       earlier capture is late.
     - bank_switch
   * - R6
     - The time base restarted at 0 with two jobs holding R near 10^12, so
       both slots stayed busy for minutes. A huge D did the same.
     - serious
     - A time-base step flushes every unreleased job, and the collision
       reference then comes from the packet it spares. D is at most 65,535.
       A capture time in the future is rejected (reason 4).
     - time_step, step_before_release, step_at_cutoff, step_late_window,
       reject_reasons
   * - R7
     - A job finished BP in its cutoff cycle with the OSD engine free. OSD
       started on a job already handed to the egress, its writes landed in
       the next job's slot and delayed the next OSD by about 1,300 cycles.
     - serious
     - The cutoff has priority over every grant, handover and event in its
       cycle, engine writes carry a job tag, and stale writes are dropped.
     - cutoff_race
   * - R8
     - A frame for a bank that was not valid was reported as a framing error.
     - minor
     - The bank-valid check comes before the framing check.
     - reject_reasons
   * - R9
     - A 128-column code in the full build left sorted column 0 far from the
       retire position.
     - minor
     - The load is padded to N_MAX cycles, and the OSD-0 time formula counts
       it.
     - smaller_code, gf2_elim unit test
   * - R10
     - Two jobs 137 cycles apart gave the second a latency of 3,907.
     - minor
     - The latency budget is stated for a job that finds both engines free.
       A closer job waits and may be cut off, which is the specified
       fallback.
     - close_jobs
   * - R11
     - The 128 by 64 layout build is well over 40,000 cells, and a layout
       unit by unit leaves the paths between units and the macros beside
       their users unchecked.
     - minor
     - make pnr lays out lbo_top of that build as one flat block with every
       RAM macro placed, and times it at both corners after extraction.
       make pnr-unit still lays out the eight units one at a time from the
       same config and SDC.
     - make pnr, make pnr-unit
   * - S1
     - N = 512, a header lost to a low TREADY. The consumer read the first
       correction word as a header and shifted the rest, and a lost TLAST
       joined two packets.
     - serious
     - o_cor_tuser carries the beat index, 0 for the header. A consumer
       discards any packet with a missing index.
     - overflow
   * - S2
     - An arm for B = 10,000 applied at 10,030. A frame captured at 10,010 was
       already bound to the old bank, and an arm after B + D never retired.
     - serious
     - An arm is refused unless B is later than the expected time of the
       cycle it is applied in, and in a discontinuity cycle and the flush
       cycle after it.
     - bank_switch, arm_expected_time
   * - S3
     - A time-base step while a switch was pending kept B and the retire
       time, so new captures were bound to the old bank and D stayed locked
       for a million cycles, or for ever after a forward jump.
     - serious
     - A step completes the switch when B had been reached and cancels it
       otherwise, and clears the floor. Both outcomes raise an interrupt.
     - switch_step
   * - S4
     - A flush hit a job whose header had already been sent. The packet was
       cut short, or a delivered correction was reported as flushed.
     - serious
     - A flush covers only jobs whose header is not sent. A releasing job
       finishes its packet and check and gets no record.
     - time_step, sw_flush, step_at_release, step_mid_packet,
       flush_at_release
   * - S5
     - D raised after a switch retired. A delayed frame captured before B
       passed the late check with the new D and was decoded with the wrong
       code.
     - serious
     - B stays as a floor after retirement. Captures before it are late,
       whatever D is, until the next switch or a time-base step.
     - bank_switch

Review of the timing change
---------------------------

Taking the time base and the reset off every port-to-port path changed the
timing architecture: timed events are decided a cycle ahead on the expected
time, a discontinuity acts in its flush cycle, and every output is a flop. A
reviewer who had no part in the change read only the requirements and the
changed specification and worked cases through it. Each finding below is fixed
in the specification, and the RTL follows it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - An arm applied in the discontinuity cycle itself passed the check on
       the expected time and became pending in the flush cycle, after the
       resolution. Its boundary was on the old time base, so the switch
       could stay pending and both banks locked.
     - serious
     - The arm is also refused in a discontinuity cycle.
     - arm_expected_time
   * - P2
     - A software flush accepted at R - 2 flushed the job in R - 1, while the
       release flop loaded in R - 1 still sent its header at R, so the job got
       a record and a packet. A step landing on R - 2, B - 2 or B + D - 2 did
       the same to a release, an active-bank change or a retirement.
     - serious
     - A job flushed, or a switch resolved, in a flush cycle has no timed
       event after it, and the event flops are qualified with the flush.
     - flush_eve, switch_resolve_eve
   * - P3
     - The flush-record time was the time base of f - 1 in the
       specification and of the flush cycle in the interface.
     - serious
     - The time base of f - 1 in both.
     - flush_eve, step_before_release, sw_flush
   * - P4
     - A ready driven from a flop was still high in the first cycle of
       reset, so a port took a transfer while the logic behind it was in
       reset.
     - serious
     - The logic is reset from a registered copy of i_rst_n, and the port
       flops take i_rst_n itself, so a transfer in the first reset cycle
       meets logic that is not yet in reset. The correction port also idles
       in the last cycle of the logic reset, which a one-cycle reset needs.
     - reset_held, reset_mid_packet, reset_midtraffic, make formal
       (release, one-cycle reset)
   * - P5
     - A step in the header's own cycle sends the header in a cycle whose
       time base is not R.
     - minor
     - Stated as the one departure from release at R, which the block cannot
       avoid for a step it has not seen. The H.e check counts from the
       header's cycle.
     - step_at_release
   * - P6
     - The text let a frame admitted in a discontinuity's flush cycle
       survive, said the ingress never stalls, and left an overflow in the
       first reset cycle open.
     - minor
     - Survival in the flush cycle only under a software flush, the ingress
       stalls only around reset, and a beat lost in the first reset cycle is
       not counted.
     - step_late_window, reset_held
   * - P7
     - An arm with B one cycle after the expected time and D = 0 needs B - 1
       and B + D - 1 in registers before the arm is applied.
     - minor
     - Both are kept ready from the SWITCH and DELAY registers.
     - arm_next_cycle


Review of the memory-protection plan
------------------------------------

Memory protection (release 1.1) adds a SECDED code to every RAM of the block,
reporting of what it finds and an error injection. A reviewer who had no part
in the plan read the requirements, the architecture, the plan and the 1.0
specification, and worked cases through it at limits and mode changes and
against the budgets. Each finding below is fixed in the specification. The
memory tests run in the small build, and those marked so also in the layout
build.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - E1
     - D below the worst case. OSD-0 was ready and five sweep groups had
       merged when a column-store word with a double error was read. The
       plan sent an all-zero correction with a status of its own, which fails
       H.e = s for any nonzero syndrome and is not a fallback of the
       requirements. A schedule or dense error did the same to a job whose
       BP result never used the bad word.
     - serious
     - No new status and no zero correction. The job leaves with the best
       clean result by the normal fallback order and its normal status, and
       header bit 21 says that an uncorrectable error stopped part of its
       work.
     - mem_single_double (small, layout), mem_dense_paths,
       mem_cstore_groups (small, layout)
   * - E2
     - A double error in schedule slot 3 of bank 0. In the model job A
       converged at iteration 1, while in hardware the corrupted switch bits
       misrouted messages and A held BP for 1,300 cycles and then OSD. Job B
       on bank 1 waited about 600 cycles and was cut off in its sweep. B never
       read bank 0, but engine occupancy depended on the corrupted data.
     - serious
     - After an uncorrectable error every engine occupancy is fixed by the
       specification: BP ends where the flag acts and sends no handover, OSD
       ends at E0 after a dense error and at the merge after a column-store
       error.
     - mem_sched_two_banks (small, layout), mem_dense_paths
   * - E3
     - D below the worst case with the cutoff during elimination. A dense
       error read 1,000 cycles earlier had marked a job that left as BP hard
       decision and never used the dense data. A sweep read at cutoff - 6
       marked a job whose group would merge only after the cutoff.
     - serious
     - The flag travels with its data and acts where the data would first
       change the record (the convergence decision or hard-decision write,
       the OSD-0 write, a group merge), under the record write's tag and
       cutoff rules.
     - mem_cutoff_mark, mem_cstore_groups
   * - E4
     - Flags were per word. A double error in the unused tail of a schedule
       word, in dense rows at or above M or in adjacency columns at or above
       N marked every job on the bank. Masking a partial last column-store
       word as a whole missed a double error in the live entry u[8] of a
       9-column store.
     - serious
     - Flags are per 64-bit chunk under a use mask built from N, M, L, K and
       the fixed map of ignored bits. A partly used word is never masked as a
       whole.
     - mem_unused_chunks, mem_cstore_groups (the last, partly used word)
   * - E5
     - One double error in an active schedule slot at I = 32 gave 65 flagged
       reads per job. Each wrote a record, so the 16-entry FIFO overflowed
       within the first job and later rejection and flush records were lost.
       A single upset raised the CE interrupt every 40 cycles.
     - serious
     - Sticky marks per slot and RAM gate reporting: at most one CE count,
       one UE count and one record per job and RAM. The captures keep the
       first event.
     - mem_record_flood
   * - E6
     - The zero correction of E1 would have failed the H.e check and been
       counted in HE_FALLBACK, which is defined for statuses 4 and 5 only.
     - minor
     - Gone with E1. An adjacency error voids the check of its job, which
       counts no mismatch.
     - mem_adj_check (small, layout)
   * - E7
     - The injection was underspecified: which codeword of a multi-chunk word,
       whether a refused write uses it up, arming and writing in one cycle,
       and short last chunks.
     - minor
     - The register names a chunk, a refused write does not use it up, short
       chunks pad to 72 bits, and the specification fixes the same-cycle
       case.
     - mem_inject_switch, mem_inject_traffic, mem_inject_rules,
       mem_arm_on_write (small, layout), mem_registers, mem_reset, the
       reference model's self-test (make test-model)
   * - E8
     - Several flags in one cycle (BP, OSD and egress with both slots busy)
       left the first capture and the record order undefined.
     - minor
     - The specification fixes both: slot 0 first, and records in the order
       rejection, slot 0, slot 1.
     - mem_same_cycle (both slots' acts, a rejection and a flush in one
       cycle), mem_first_event
   * - E9
     - The wrapper rule would have put a 512 x 32 check array into
       fakeram7_128x64 and a 288-bit word into a second 256-wide slice. The
       counters were called saturating, where the 1.0 counters are 32 bits
       and wrap.
     - minor
     - The wrapper may choose other fakeram7 macros, each listed in the
       layout configuration with a model. The counters follow the 1.0 rule.
     - make pnr, make elab, the ecc unit test
   * - E10
     - The plan gave a wrong reason for having no scrubber (the schedule RAM
       idles 16 of every 40 cycles).
     - minor
     - The reason given is that a locked bank takes no writes by design and
       a single upset is corrected on every read.
     - Specification, Memory protection, Reporting

Review of the erasure-map and scaling-schedule plan
---------------------------------------------------

Release 1.2 adds a per-job erasure map and a per-pass scaling schedule. A
reviewer who had no part in the plan read it against the requirements, the
architecture and the 1.1 specification and RTL, and worked cases through it.
Each finding below is fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - ERASE_LLR = -128, every bank prior +40, column 5 erased and syndrome
       H e5. Check pass 0 converges on the effective priors, but the slot's
       hard decision was loaded at admission from the bank priors, so the
       block sent zero with status BP converged where the model sends e5. A
       job cut off before its first variable pass and a schedule UE at
       iteration 0 did the same.
     - serious
     - One effective-prior function in the package serves every consumer of
       a prior, the admission hard decision included.
     - erase_iter0 (small, layout)
   * - A2
     - The effective prior was formed once at BP start. The variable-node
       banks reload the prior at every variable pass, so from variable pass 0
       on an erased column went back to its bank prior, and every later
       message, the sort and the OSD result differed from the model.
     - serious
     - The effective prior sits on the live prior path for the whole job, and
       the unit contracts say that the banks reload it at every variable
       pass.
     - erase_prior_reload, erase_map (small, layout, full), erase_llr
   * - A3
     - An all-zero map compared with the same frame on a plain bank. The
       erasure beats move BP's start, so below the worst-case D a cut-off job
       can differ honestly.
     - minor
     - The plain-bank comparison holds only at a D that completes every job,
       and the model decides below it. A bank with both features off matches
       release 1.1 in results and statuses, and a phase length changes only
       where the formulas say.
     - erase_zero_map
   * - A4
     - PARAM has no free 8-bit field, and 1.1 software may leave its unused
       bits set.
     - minor
     - ERASE, ASCHED and ERASE_LLR go in a second parameter word, PARAM2.
     - alpha_table_errors, params2_reset (small, layout)
   * - A5
     - The iteration index of alpha was ambiguous against the header's
       iteration count, and the mutants of the changed units were picked by
       hand.
     - minor
     - alpha_k scales variable pass k of the specification. Mutant rows are
       drawn by the mutant table's own seeded rule.
     - alpha_schedule (small, layout, full), alpha_last_iteration,
       alpha_constant (small, layout), make mutants

Review of the soft-syndrome and exhaustive-sweep plan
-----------------------------------------------------

Release 1.3 adds soft syndrome input and an exhaustive order-w sweep. A
reviewer who had no part in the plan read it against the requirements, the
architecture, the 1.2 plan and the 1.2 specification and interface. It found
the BP rule with the syndrome node, the pairing of flips with iterations, OSD
on s xor f, the H.e check, the counts (2,517 candidates, 315 groups), the
latency and the rate sound, and reported the cases below. Each is fixed in the
specification.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - OSD_E, ORDER 3, lambda 16, winner {u0, u1, u2}. The slot record, the
       best-candidate write and the egress gather held two flipped columns,
       so the third was dropped, H.e xor f differed from s under status 1
       and HE_ERROR was raised.
     - serious
     - The result record, the best-candidate write and the gather carry
       four flipped columns.
     - osde_wide_winner (small, layout, full), osde_orders
   * - T2
     - A soft baseline with mu = 63 never flips a check, so with 1 % of
       measurement errors and M = 128 about 72 % of samples fail by rule and
       any decoder beats it. With v drawn around the flipped bit, a quarter
       of the flipped checks read mu = 63 and can never be flipped.
     - serious
     - v is drawn around the true bit, and a measurement error is a wrong
       sign of v. The baseline sets every mu to the quantized LLR of the
       marginal error rate, and the soft count must be lower by more than
       three standard deviations of the paired difference. Each run reports
       the share of mu = 63.
     - make lfr (soft runs)
   * - T3
     - The 64-bit header is full, and a scored count of 2,517 needs 12 bits.
     - minor
     - Status takes 3 bits and rank 9, job and time stay, and the interface
       gives the new layout for every bank.
     - every top-level test (the scoreboard decodes the 1.3 header),
       full_latency_osde
   * - T4
     - M = 8, a hard frame with syndrome 0x03 sent to a soft bank read as
       v[0] = 3, converged at iteration 0 and left as zero with no record.
       With N = 448 and M = 64 a hard frame with a map is as long as a soft
       frame without one.
     - minor
     - The header beat's TUSER carries the kind bits (soft, map), and a kind
       that does not match the bound bank is a framing error.
     - frame_kind (small, layout, full; N = 448 and M = 64 on the full
       build)
   * - T5
     - A 1.2 driver may leave PARAM2's unused bits set and so turn SOFT on,
       or write an ORDER of 5 to 7 and lose ERASE and ASCHED to SLVERR.
     - minor
     - SOFT, OSD_E and ORDER go in a third parameter word, PARAM3, cleared
       by reset.
     - param3_errors, soft_reset (PARAM3 cleared by reset)
   * - T6
     - ORDER 0 or lambda' = 0 gives no groups, and status 1 and the engine's
       done both came with a last merge, so the sweep had no end.
     - minor
     - An empty sweep completes at the cycle of the first merge with status
       1 and scored 1, and the engine frees the cycle after.
     - osde_short (small, layout, full), osde_orders

Review of the layered-BP and cluster-local OSD plan
---------------------------------------------------

Release 1.4 adds a layered BP schedule and cluster-local OSD. A reviewer who
had no part in the plan read it against the requirements, the architecture and
the 1.3 plan. It worked the layered numerics through a six-check code in two
layers, hard and soft, and found them exact in 10 bits with flips and
convergence paired as in flooding. It also found the cost changes of the
clusters additive, H.e xor f = s, the second dense read free of the loader,
and the budgets unchanged. Three findings are serious, all in the labeller.
Each row is fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - U1
     - A plain label loop ANDs the column with every check's id, ORs over 256
       checks, picks an id and relabels every check, about 20 gate levels
       against the 13 of the elimination loop. At two cycles a column and
       k* = 512 the labels are ready about 508 cycles after elimination, and
       the worst case grows to about 3,170 cycles.
     - serious
     - A one-column lookahead: the ids that column c + 1 touches are formed a
       cycle early against the state before c, and whether c and c + 1 share
       a check comes from the two columns, so the loop only remaps an 8-bit
       id set. The labeller was synthesized alone before the sweep side was
       built on it.
     - make synth-unit UNIT=lbo_cluster_label, make synth
   * - U2
     - Sorted columns c0{0,1}, c1{0,1}, c2{2,3}, c3{2,3}, c4{4,5}, c5{1,2},
       s' on all six checks. k* = 5 with clusters {c0,c1}, {c2,c3}, {c4}, and
       the result flips c1 and c3. k* is known a few cycles after c4 retires,
       and a labeller in step with the elimination has merged the first two
       clusters through c5 by then, so only one of c1 and c3 is flipped.
     - serious
     - The labeller runs behind the retire position by at least the latency
       of the k* detection, reads only region columns and stops at k*.
     - cluster_past_kstar, cluster_label unit test, model self-test
   * - U3
     - c0 to c7 take ids 0 to 7, c8 merges 1 to 5 into 0, c9 merges 6 and 7
       into 0, then an isolated c10 and its copy c11 form a second group.
       With ids never reused c10 joins cluster 0 and one flip is made, while
       a union-find makes two.
     - serious
     - An id is freed when its cluster is merged away, a new component takes
       the smallest free id, and only with all eight live does it join
       cluster 7. The model applies the same rule on top of its union-find.
     - cluster_many, cluster_label unit test, model self-test
   * - U4
     - c0{0,1} pivot, c1{0,1} non-pivot, c2{2,3} pivot, s' on checks 0 to 3,
       so k* = 3. c3{2,3} lies past the region with a lower weight than c2,
       so OSD-CS flips it and cluster mode cannot.
     - minor
     - The OSD-CS best is kept beside the cluster bests, and the combination
       is released only when its cost is strictly lower.
     - cluster_vs_cs, cluster_ties
   * - U5
     - I = 32 and G_L = 4 update each check 8 times in the cycles in which
       flooding updates it 32 times.
     - minor
     - Not changed. Every lane takes one edge per cycle, and a layer cannot
       start before the one before it has been scattered, so per-layer
       schedule slices would still cost G_L times 2w slots. The LFR runs
       report both schedules at the same pass count.
     - make lfr (layered runs), rate_2048_layered, full_latency_layered
   * - U6
     - LAYERS set with PARAM4 at reset wastes passes, and a full layer decode
       in every lane is large.
     - minor
     - A PARAM4 word with decreasing boundaries gets SLVERR, the reset case
       is defined, and the router sends each pass's active range so that a
       lane makes two compares.
     - param4_errors, layered_empty
   * - U7
     - An uncorrectable error on a label read had no outcome.
     - minor
     - The combination is dropped, the sweep releases the OSD-CS best, and
       the header's memory bit is set. The labeller reads only region
       columns, so an error past k* is never seen.
     - cluster_label_ue, cluster_ue

Review of the large-matrix and sliding-window plan
--------------------------------------------------

Release 2.0 lets a bank hold up to 4,096 columns with OSD on the 512 least
reliable, and adds sliding-window banks. A reviewer who had no part in the plan
read it against the requirements and the 1.4 specification and interface. It
recomputed the budgets and found them as the plan gives them: OSD-CS at full
large size completes at T_L + 8,942, so D = 9,216 leaves 265 cycles for the
frame, a 69-beat erasure frame included, one frame every 8,192 cycles finds a
free slot, and the table map fits 256 KiB a bank. Three findings are serious.
V3 concerns the large matrices, and V1, V2, V4 and V5 the window banks.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - V1
     - The predecessor was the previously admitted window job, which breaks
       across a flush. (a) Window t is released and in its check when a
       flush removes window t + 1. A START admitted next took t + 1 as its
       predecessor, cleared K and started at once, and t's check then wrote
       the old chain's K over it, so the next window decoded raw xor a wrong
       K and its own check compared against the same wrong s. (b) A software
       flush whose flush cycle admits window t + 2 removes t + 1, and t + 2
       either waits forever on t + 1's check or takes a K one shift short.
     - serious
     - The predecessor is the last window job admitted and not flushed, so a
       released job in its check stays one. Every flush breaks the chain in
       its own flush cycle, and a window frame without START admitted in
       that cycle is rejected with reason 14.
     - window_flush_survivor (a), window_flush_admit (b), the BP start
       property of make formal
   * - V2
     - The window period was said to cover the compute time whatever D is.
       With D = 30,000 and P = 10,240 a window job holds its slot to about
       D + 583 after capture, so window t + 2 finds both slots busy, is
       rejected and breaks the chain, and every later window gets reason 14
       until a START.
     - serious
     - The specification states both conditions on P, the compute one and
       ``2 P >= D + PB + ceil(N/8) + 6 - (T_L - T_c)`` for the slots.
     - window_large_delay
   * - V4
     - The memory bit of a successor after a UE in its predecessor's check
       could not always be set. The collision rule allows
       R(t + 1) = R(t) + 65, so a successor cut off before its BP has sent
       its header when the UE acts at about R(t) + 583.
     - minor
     - The bit is set at the successor's take in E + 1 and leaves with the
       header when the header is committed after that cycle. Otherwise the
       reason-12 record and the broken chain tell software.
     - window_check_ue, with the successor's header before and after E
   * - V5
     - PARAM5 reset to NC = 0, outside its range, so a window bank marked
       valid without a PARAM5 write sent header-only packets and never moved
       K.
     - minor
     - Reset gives NC = N_MAX and SH = 0, and software writes PARAM5 before
       it marks a window bank valid.
     - window_param5_reset
   * - V3
     - The plan grew the layout build to 256 columns, while the requirements
       name a 128-column, 64-check build for the layout.
     - serious
     - The layout build stays 128 x 64 with N_OSD = 128 and L_MAX = 12, and
       decodes as release 1.4 does. The restricted OSD runs in the small
       build (N_MAX 128, N_OSD 64) in CI, coverage and the proofs, and goes
       through synthesis in the full build.
     - make pnr on the 128 x 64 build, every layout row of make test

Known issues
============

Each entry is a failing check, a missed target, a limitation an integrator
must plan for, or a weakness found by review, with its reason. The release has
every feature of the specification, and no entry is a known hang. The failing
checks are the logical-failure entries. Their runs are listed in
dv/tests/known_failures.txt, so make lfr reports them as XFAIL and CI does not
fail on them.

Open items
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason and status
   * - Logical-failure target missed on qc256
     - make lfr gives 3,982 fixed-point failures against 4,535 in double
       precision on the full-build qc256 code (ratio 0.878, target band 0.9
       to 1.1). The fixed-point build fails less often. The cause is the floor
       in floor(alpha x min / 16), which from the second variable pass on
       lowers most message magnitudes and damps BP, so the fixed model
       converges on 13,609 samples against 12,833. The hard decisions first
       differ after variable pass 2 or 3 on all 3,093 samples where only one
       build fails. A diagnostic double build with the floor added and fed the
       fixed-point prior fails 3,929 times (ratio 1.013), and with saturation, the floor, the sort bins and
       the start value of 63 added it matches the fixed model on every sample
       of every code, so the two builds run the same algorithm. The target and
       the floor are kept on banks of N <= N_OSD. Rounding to nearest, which
       the specification takes on wider banks, gave 5,117 against 4,535 on
       this code (1.128, above the band) when a trial model rounded on every
       bank (make lfr), so it was not extended to them. The other codes lie
       within the band (make lfr).
   * - Logical-failure target missed on qc256 with the exhaustive sweep
     - make lfr gives 4,280 fixed-point failures against 4,848 in double
       precision on qc256 with the exhaustive sweep of order 3 at lambda 16
       (ratio 0.883), and 4,281 against 4,851 at order 4 (0.882), on the
       samples of the flat qc256 run. The runs fall below the band for the
       same reason as that run, the floor in floor(alpha x min / 16), which
       acts in BP before the sweep. The order runs of the other codes lie
       within the band (0.931 to 1.008). On the quasi-cyclic codes the
       exhaustive sweep also fails more often than OSD-CS on the same samples
       (qc256 4,280 against 3,982), because their K is large and the sweep
       tries only the first 16 non-pivot columns, where OSD-CS flips every
       one of them once. The target is kept.
   * - Logical-failure target missed on three erasure runs
     - make lfr gives 7,355 fixed-point failures against 8,400 in double
       precision on qc256 with the erasure map (ratio 0.876), 2,867 against
       3,203 on qc64 with the map (0.895), and 3,385 against 3,856 on qc64
       with the map and the scaling schedule (0.878), where the band is 0.9
       to 1.1. As on the flat qc256 run, the fixed-point build fails less
       often, because the floor in floor(alpha_k x min / 16) damps BP. A
       diagnostic double build with only the floor added gives 7,194, 2,773
       and 3,302 failures (ratios 1.022, 1.034, 1.025). With saturation, the
       floor, the sort bins and the start value of 63 added, and fed the
       fixed-point priors, it gives exactly the fixed-point counts. The target
       and the specification's rounding are kept. The other 21 erasure runs
       lie within the band, and on every code the map lowers the failure
       count (make lfr).
   * - Logical-failure target missed on qc256 with layers
     - make lfr gives 4,175 fixed-point failures against 4,695 in double
       precision on qc256 with two layers (ratio 0.889), and 4,443 against
       5,149 with four (0.863). As on the flat run, the floor in
       floor(alpha_k x min / 16) damps BP, so the fixed model converges on
       12,933 and 11,100 samples against 12,052 and 10,129. A diagnostic
       double build with the floor added and fed the fixed-point prior of 12
       fails 4,110 and 4,362 times (ratios 1.016 and 1.019). On its own prior
       of 4 ln 19 it fails 3,712 and 4,051 times (1.125 and 1.097), because
       the rounding of the floor depends on the prior in quarter-LLR steps.
       With saturation, the sort bins and the start value of 63 also added
       and the fixed prior, it matches the fixed model on every sample. The
       diagnostic build is not part of the project. Why the gap is wider with
       four layers than with flooding was not analysed. The layered runs of
       the other codes lie within the band (0.947 to 1.076). The target and
       the specification's rounding are kept.
   * - Logical-failure target missed on qc256 in cluster mode
     - make lfr gives 3,982 fixed-point failures against 4,535 in double
       precision on qc256 in cluster mode (ratio 0.878), the counts of the
       flat run. On this code the region holds 1.01 clusters on average and
       more than one on only 27 of 6,391 sweeps, and the combination is never
       released, so both builds give the OSD-CS result on every sample. The
       cause is that of the flat run. A diagnostic double build with the
       floor added and fed the fixed-point prior fails 3,929 times (1.013).
       The cluster runs of the other codes lie within the band (0.948 to
       1.047). The target is kept.
   * - Logical-failure target missed on the qc256 soft run
     - make lfr gives 1,718 fixed-point failures against 2,060 in double
       precision on the qc256 soft samples at p = 0.04 (ratio 0.834). In both
       builds nearly every failure ends with flips that differ from the
       measurement errors (1,696 and 2,043). The floor in
       floor(alpha_k x mag / 16), which also scales the message to the
       syndrome node, accounts for the gap. A diagnostic double build with the
       floor, the fixed-point prior and mu limited to 63 fails 1,706 times
       (1.007), and with saturation, the sort bins and the start value of 63
       also added it gives the fixed model's correction and flips on every
       sample. The fixed prior without the floor widens the gap (2,105
       failures). The diagnostic build is not part of the project. The run is
       at p = 0.04 so that it fails more than 1,000 times, and it lies 36.3
       standard deviations of the paired difference below the fixed-mu
       baseline. The target is kept.
   * - lbo_code_store alone misses timing with an ideal clock at full size
     - make synth-unit UNIT=lbo_code_store on the full build gives +22.9 ps
       by the layout estimate and -748 ps with an ideal clock (+34.6 and
       -1,479 before the window fields), on the path
       from the i_dense_rd_bank input, which the unit-alone constraints start
       at 40 % of the period, to the address pins of the 32 dense macros of
       a bank, a fan-out that synthesis leaves unbuffered. In the block the
       input comes from a flop of the OSD engine. make synth met on the
       large-matrix tree (+8.6 ps by the layout estimate, +66 ps with an
       ideal clock), and so does this tree (+7.7 ps and +108 ps), since the
       OSD read bank comes from a flop of the sequencer.
   * - lbo_osd0 alone misses timing with an ideal clock
     - These figures are from release 1.4 and were not measured again on
       the large-matrix RTL, which changed the unit's abort gating.
       make synth-unit UNIT=lbo_osd0 gives +209.1 ps by the layout estimate
       but -69 ps with an ideal clock, on the path from the i_finish input,
       which the unit-alone constraints start at 40 % of the period, to the
       write data of the column store. The 1.1 RTL gives the same -69 ps. In
       the block i_finish comes from a flop of the OSD engine, and make synth
       meets on the full build (+58.2 ps by the layout estimate, +134 ps with
       an ideal clock), as does lbo_osd_engine alone (+1.6 ps and +29 ps). The
       write data is zeroed past the last live entry of a part word in the
       cycle of i_finish, and moving that a cycle later would move the
       column-store write cycles that the specification fixes.
   * - Formal proofs are bounded
     - Every formal task is a bounded check from reset, with the depths in
       dv/formal/README.rst. Slot reuse (a third admission into a slot freed
       by its H.e check, and its header) is reached only in the restricted
       deep environment, and the full environment is checked to step 20 to
       24. No unbounded proof was run.
   * - make ci runs past half an hour
     - The .ci/run of this tree took 2,867 s on 8 cores with nothing else
       running, against the half hour that CI aims at. Its coverage step took
       2,631 s. An earlier tree took 1,437 s, and the cause of the difference
       was not analysed.
   * - Reach leaves out window jobs
     - Every formal task of the job path but reach runs with WINDOW, START
       and PARAM5 free at its depth. Reach, the cover task at depth 47 on
       smtbmc, keeps WINDOW tied to zero and PARAM5 at its reset value, so
       none of its covers is reached through a window job. It is the longest
       task of make ci (1,520 s in the .ci/run of this tree) with the window
       tied off, and on smtbmc the window-free release task was still in its
       last step after 30 minutes, so reach with the window free was not
       run. The window covers are reached by carry_cover at depth 34. The
       window-free tasks were each run alone beside other work (release
       328 s, ownership 1,367 s, memory 1,635 s, release_step 198 s,
       fallback 183 s and record 759 s, at a load average of 12 to 18), and
       all of them again inside the .ci/run of this tree, where they passed
       (see the README).

Limitations
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason and status
   * - A header can leave on a stepped time base
     - The block decides a release a cycle ahead, so a time-base step in the
       header's own cycle cannot stop it, and that header leaves in a cycle
       whose time base is not R. The packet and its check complete and the
       job gets no record. On a time base that advances by one the header is
       always in the cycle whose time base is R (step_at_release).
   * - Transfers outstanding at reset are lost
     - A transfer taken in the first cycle of reset is taken by logic that is
       reset in the next cycle, so a write response, read data, frame or
       table burst it started is never completed. AXI masters must be reset
       with the block or treat such a transfer as lost.
   * - Hold constraints for layout
     - syn/lbo.sdc gives hold a clock uncertainty of 20 ps (50 ps for setup).
       The inputs get a minimum delay of 5 % of the period (130 ps), because
       they come from flops on the same clock tree, whose edge arrives about
       an insertion delay of 100 ps after the ideal edge. The outputs get a
       minimum delay of -120 ps, that insertion delay plus a hold time of
       20 ps for the flops that capture them, so an output must hold until
       140 ps after the ideal edge. On the whole block (make pnr) the worst
       hold slack at an output is +133.9 ps at the best corner and +345.3 ps
       at the worst, and the worst on any path +6.9 ps. Unit by
       unit (make pnr-unit) the best-corner hold margins are 5.0 ps
       (lbo_ingress) to 15.2 ps (lbo_code_store), with lbo_job_seq at 5.9 ps
       and lbo_osd_engine at 7.9 ps. The layout's hold repair also delays
       paths from the inputs, so the worst setup paths of the whole block run
       from input ports through hold buffers, at +205.4 ps at the worst
       corner. The insertion
       delay, the capture hold time and these margins must be agreed with
       the integrator of the decoder chip.
   * - Setup margins at full size
     - The full build of 4,096 columns meets 384 MHz by +28.5 ps by the
       layout estimate and +66 ps with an ideal clock (make synth), against
       +21.2 ps and +86 ps at release 2.0, +58.2 ps and +134 ps at release 1.4, +59.1 ps and +73 ps at release
       1.3 and +11.7 ps and +25 ps at release 1.2. At release 1.4, alone, the
       tightest unit is lbo_osd_engine, +1.6 ps by the layout estimate and
       +29 ps with an ideal clock on its port-to-port path from i_abort to
       o_done under the 40 % port budgets (+74.8 ps and +194 ps at release
       1.3, and +23.5 ps and +134 ps on an earlier 1.4 run while the cluster
       sweep was being integrated). Inside the block that path starts and ends
       at flops. lbo_cnp alone is synthesized at its default INDEX of 0,
       where the two compares of the layer range fold to constants, so the
       range compares of the other lanes are timed only in the engine and in
       the full block. With an ideal clock the worst path runs from the
       table port's AWADDR to the chunk count of lbo_tbl_axi. The full build
       is not laid out, so no buffer repair runs on it, and its netlist
       breaks the cells' drive limits on many nets. A timing of the saved
       netlist by itself with the same libraries and SDC and no wire load, a
       step that no make target runs, counts 12,324 max-slew and 598
       max-capacitance violations. Among them are the gates from the
       sequencer's OSD bank flop to the address pins of the 32 bank-1 dense
       macros (160 fF on an AO32x1 whose limit is 46 fF), whose delays that
       timing extrapolates far beyond the cells' tables. It gives that path
       +847 ps and the netlist's worst setup path +438 ps, and with an ideal
       clock it misses hold at the correction port's outputs by 54.9 ps,
       because the output minimum delay assumes the clock tree's insertion
       delay. These figures are therefore estimates only.
   * - Layout of the whole block
     - make pnr lays out lbo_top of the 128 x 64 build whole and flat, and it
       routes and meets setup and hold at both corners after extraction. The
       full-size build is synthesized and timed (make synth) but not laid
       out, so its paths between units are timed only by the synthesis
       estimate and its macro placement is not checked. No DRC beyond the router's and no LVS were
       run, because the flow's ASAP7 platform has no sign-off deck.
   * - Gate-level checks on one build and one test
     - make gates runs the smoke test and the reset check from X on the
       synthesized small build only. The job checker and the RTL assertions
       do not run on the netlist, cell timing is not simulated, and the RAMs
       are the project's simulation models.
   * - Soft jobs do not correct a flip that BP misjudges
     - OSD decodes s xor f with the flips of the last BP iteration and flips
       only data columns, as the specification gives it. A measurement error
       that BP leaves unflipped, or a right measurement that it flips, is
       therefore never corrected, and most failures of the soft runs of make
       lfr are such flips (3,053 of 3,303 on the full hgp code). On codes with
       redundant checks a wrong flip can also leave s xor f outside the column
       space, and the job ends OSD inconsistent with the BP hard decision.
   * - A layered pass costs a flooding iteration
     - A pass of a layered bank takes the cycles of a flooding iteration and
       updates only the checks of one layer, so a bank with I = 32 and G = 4
       sweeps its layers 8 times where flooding updates every check 32 times.
       The gain of the layered schedule is in how BP converges, not in
       cycles, and make lfr reports both at 32 passes. On qc256 the layered
       runs fail more often than flooding at the same pass count (4,175 at
       G = 2 and 4,443 at G = 4 against 3,982), and on the hgp codes less
       often.
   * - The record's flipped columns are paired on a cluster bank
     - A cluster bank writes the columns of cluster t into record slots 2t
       and 2t + 1, so the valid slots of a combination are not packed from
       slot 0. No port shows the record, and the egress matches every valid
       slot.
   * - The block does not check a schedule
     - A bank whose schedule does not hold every edge exactly once gives
       undefined BP results, as the interface document states.
   * - o_syn_tready shares its flop with the registered reset
     - The stream ready and the registered reset are the same function of
       i_rst_n, so synthesis merges the two flops, and o_syn_tready is driven
       through the reset fan-out. It is still a flop output, with 420 ps of
       slack in the full-size synthesis (make synth).
   * - Two response bits are constants
     - o_ctl_rresp is always OKAY and bit 0 of o_tbl_bresp is always 0. They
       are tied off rather than driven from flops, and carry no path.

Verification gaps
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason and status
   * - The large-feature test checks agreement with the model only
     - large_features runs every bank feature with N > N_OSD and compares
       each packet with the model. It does not show on its own that each
       feature changed the decode, which the feature tests of earlier
       releases show at N <= N_OSD.
   * - The large-matrix logical-failure run is outside make lfr
     - The run of full/hgp4096 takes about as long as all the other runs of
       make lfr together, so it runs under make lfr-large, outside make ci.
   * - Mutant proofs rest on assumptions
     - M10, M30 and M33 are proved equivalent by eqy on the small build
       (dv/mutants/README.rst). Those proofs assume that a RAM ignores its
       pins while it is not enabled and that flops cut into shared inputs
       start equal, and the M30 proof holds from the first reset.
   * - Unit testbenches written by the units' designers
     - The reference inside dv/unit/osd_cs is a behavioural implementation of
       the specification's group order, for OSD-CS, the exhaustive sweep and
       the cluster bests, and dv/unit/cluster_label checks the labeller
       against vectors of a set-based reading of the region and cluster
       rules. Both are independent of the RTL but were written by the units'
       designers, not by a verifier. Both units are also checked at the top
       level against the reference model, which a verifier wrote.
   * - The cluster combination seldom arises on the project's codes
     - On qc32, qc64 and qc256 the region formed one cluster on every frame
       the model's probe was shown, and on the hgp codes the clusters rarely
       hold a column that lowers the cost. make lfr used the combination on
       2 of 20,000 samples of full hgp and on none of the other codes. The
       combination of two clusters or more is therefore tested on hand-built
       codes of alpha 0 (dv/gen/lbo_cluster_cases.py), where BP sends no
       messages and soft frames take no flips. On the project's codes
       cluster_soft, cluster_layered and cluster_erase show frames that
       improve one cluster.
   * - Disjoint cluster vectors checked in simulation only
     - The combination XORs the pivot-row vectors of the cluster bests, which
       is exact because they lie on disjoint pivot rows, as the specification
       shows. The hardware checks this with the assertion
       a_disjoint_vectors in simulation only. The bests take the lanes of a
       group before its merge, so after a group whose column-store read
       flagged a UE they can hold a corrupted vector until their next clear.
       No merge is taken from them in that time, and the assertion leaves
       those cycles out.
   * - K below lambda on one code only
     - Only the small tiny code has fewer than 16 non-pivot columns (13), so
       osde_short runs lambda' below lambda on the small build only. The
       layout and full runs print short_lambda_run 0. osde_lambdas runs every
       lambda from 1 to 16 on every build.
   * - Double build checked against the fixed build on a narrow domain
     - make test-model compares the double build with the fixed build on
       4,000 runs where both must agree exactly (priors, ERASE_LLR and mu
       multiples of 4 within 8, alpha 16, I of 1 or 2, column weight at most
       2, no check with exactly one edge), over OSD-CS, the exhaustive sweep,
       cluster mode, soft checks, layers and erasure maps. Outside that domain
       the builds differ by design (saturation, the floor, the sort bins) and
       are compared only through make lfr.
   * - Error-record FIFO depth not in the reference model
     - The model keeps every record. The reject_reasons test checks the drop
       of records past 16, the OVERFLOW flag and its interrupt in the
       testbench itself.
   * - Most step, flush and reset tests run on one or two seeds
     - The tests of steps, flushes and resets around a release, a switch and
       an arm are directed and run on seed 1, some also on seed 2 or on the
       layout build (dv/tests/tests.txt). The mixed test combines these events
       at random on 8 small and 3 layout seeds in CI and on 200 small seeds
       outside it (make test-mixed), but it aims each event at a job phase,
       not at the exact cycles that the directed tests place.
   * - Phase bins of the mixed test need many seeds
     - One seed hits a part of the 203 event, phase, job-kind, chain, stop
       and grant bins, and the rarest landed in about one seed in 20 of a
       100-seed run. make coverage
       therefore runs the mixed test on 80 seeds beyond the listed ones and
       counts its bins with the other cover points. A change that makes a
       rare bin rarer can leave it unhit on these seeds, and make test-mixed
       reports the union over more.
   * - Window cases that the mixed test does not reach
     - An instrumented copy of the model on mixed seeds 1 to 80 of the small
       build showed that the mixed test never reaches these window cases:
       a START admitted with or behind a UE that voids its predecessor's
       check, a window frame admitted in the flush cycle of a software
       flush, a collision that only the ceil(N/64) gather length of a window
       job causes, and a window job behind a voided check whose header left
       before E + 3. Reason 14 met a broken chain together with only the
       framing and late reasons. The test also writes PARAM5 before it sets
       WINDOW and sends no periodic window stream. The directed window tests
       cover the reset value of PARAM5, the flush cycle (window_flush_admit),
       the UE (window_check_ue), the collision (window_collision) and the
       window period (rate_window, window_large_delay), each on its own, not
       mixed with the other disturbances.
   * - Memory reports across a time-base step
     - The reference model moves the adjacency act of a released job onto the
       new time base with its check, and its past reports, records,
       injections and clears with the step. The mixed test combines RAM
       errors with steps, flushes, switches and resets at random, but no
       directed test places an act on the cycle of a step.
   * - Table units of a burst cut by reset
     - The scoreboard takes the units that a burst stored before a reset as
       written, because no response comes for it. A unit whose last beat is
       taken in the first cycle of reset is not stored, as the reset rules of
       the specification give. It judges the lock from the
       active bank, a pending switch and the jobs bound to the bank, and for a
       number of cycles after a header, while the released job may still hold
       its bank for the H.e check, it takes the lock as unsure and stores
       nothing for a cut burst. The mixed test writes only unlocked banks. The model
       also learns of stored units only at the response, so the mixed test
       checks the memory registers only while no table burst is under way.
   * - Column-store arms against planned writes
     - The reference model plans a job's column-store writes at its
       admission. A MEM_INJECT write that meets the planned writes of a job
       other than the last admitted one cannot be placed, and the test fails
       with that message. The memory tests arm the column store with at most
       one job ahead, and the mixed test arms it only past the handover of the
       last admitted job or with no job in flight, holding new frames back
       until the arm has taken effect.
   * - Column-store write cycles after a dense UE
     - The specification does not say what data the elimination takes from
       a dense-image read with a UE. The RTL eliminates on the corrupted
       column, so the pivots and the column-store write cycles of that job
       can move, while the reference model places the writes as for the
       clean column. A column-store arm timed against such a job can then
       disagree with the model. The mixed test's stop event flushes a job
       whose load reads a dense UE and tries again, so no test aims a stop
       or an arm at the writes of such a job.
   * - A disarm does not free the model's injection placement
     - When the reference model places a new MEM_INJECT write, it looks
       only at the last arm and not at a disarm after it. A table arm made
       while a disarmed column-store arm is still the last one is reported
       as not placeable. The mixed test's injection event waits until the
       column-store arm of a stop event has been taken.
   * - A backdoor upset does not update the model's K
     - When a schedule or dense-image upset planted through the backdoor
       makes the reference model plan a job again, the model keeps the update
       of K that the job made when it was first planned. An upset that
       changes the correction of a window job would leave the model's K for
       the next window job stale. The upset tests (lbo_tb_test_upset.sv) run
       no window bank, so no test meets this. A column-store injection, which
       the mixed test aims at window jobs, updates K again.
   * - Memory-error reports outside the formal proofs
     - The job-path proofs give the engines' memory acts and the adjacency
       read flags to the solver, and prove the job outcomes of a UE (no
       handover after a BP UE, the engine free in the next cycle, the memory
       flag in the header) to the depths in dv/formal/README.rst. The harness
       lets an engine act in any cycle in which it may write, not only at a
       pass end. The error records, counters, captures and per-slot marks of
       the acts, and the void H.e check after an adjacency UE, are checked in
       simulation only, against the reference model.
   * - Bank switches between modes outside the formal proofs
     - The job-path proofs take PARAM2, PARAM3 and PARAM4 of both banks and
       the BP flips as free inputs, so soft frames, erasure maps, layered and
       cluster banks and the exhaustive sweep are inside the proofs of the
       release rule and in-order, exactly-once delivery. The words are held
       constant over a run, so a switch between banks of different modes is
       checked in simulation only (layered_switch, cluster_switch,
       soft_switch, erase_switch, osde_switch and the mixed test). Slot reuse
       is proved only with ERASE clear and soft banks of at most eight
       checks, and ownership, release_step and memory tie the correction data
       to zero, which none of their properties reads, to stay within the
       task time limit.
   * - Mutant M148 proved at a reduced size under the engine's drive
     - M148 leaves the last fan-out bit of the elimination array undriven.
       eqy proves it equivalent at N_OSD 8, N_MAX 16 and M_MAX 4 with the
       array driven as the OSD engine drives it (N_OSD shifts, then at most
       N_OSD steps, with a step in an abort cycle and the abort passed to the
       array). A driver that steps past N_OSD after a load would see the
       fault.
   * - Mutant M47 waived
     - M47 loads the high half of a slot's cutoff time a cycle late. The
       stale half is compared only in the second cycle after admission, where
       the admission rules keep the low halves apart, so no test can see it.
       It is waived with that reason in dv/mutants/equivalent.tsv rather than
       proved, because a proof would need the admission rules and a counting
       time base around the slot record.
   * - SECDED proof on zero data
     - The bounded proof of the code (ecc_wide, ecc_narrow) places every
       single and double error on the zero codeword and shows separately that
       the decoder equals the reference code on every codeword, which covers
       all data because the code is linear. Runs with free data under the
       errors gave no answer within 5 minutes (dv/formal/README.rst).
   * - RAM upsets through a simulation backdoor
     - An error stored through MEM_INJECT always acts at C_0, because every
       pass reads every slot below L, and is always seen first by the load of
       the dense image. Acts at a later pass, and a dense error seen by the
       labelling alone, are checked at the top level by mem_sched_upset and
       cluster_label_ue, which flip stored bits through tasks in the macro
       simulation models and in the flop arrays. The flips are placed from
       the RAM wrapper's layout. The schedule backdoor covers the small and
       layout builds, and the dense backdoor every build and both banks. The
       flop-array flips make the simulator report a second writer, and
       Verilator MULTIDRIVEN, on the small and layout dense arrays, which is
       not an error in either flow. cluster_label_ue places its window upsets
       on two columns of one hand-built case, and an upset in the label read
       cycle itself and an upset shared by two jobs in flight are checked in
       the model's self-test only.

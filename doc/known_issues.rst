Known issues
============

Each entry is a failing check, a missed target, a limitation an integrator
must plan for, or a weakness found by review, with its reason. The release has
every feature of the specification, and no entry is a known data corruption or
hang. The logical-failure entries are the only failing checks. Their runs are
listed in dv/tests/known_failures.txt, so make lfr reports them as XFAIL and
CI does not fail on them.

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
       build fails. A diagnostic double build with the floor added fails 3,929
       times (ratio 1.013), and with saturation, the floor, the sort bins and
       the start value of 63 added it matches the fixed model on every sample
       of every code, so the two builds run the same algorithm. The target and
       the specification's rounding are kept. The other codes lie within the
       band (make lfr).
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
   * - lbo_osd0 alone misses timing with an ideal clock
     - make synth-unit UNIT=lbo_osd0 gives +209.1 ps by the layout estimate
       but -69 ps with an ideal clock, on the path from the i_finish input,
       which the unit-alone constraints start at 40 % of the period, to the
       write data of the column store. The 1.1 RTL gives the same -69 ps. In
       the block i_finish comes from a flop of the OSD engine, and make synth
       meets on the full build (+59.1 ps by the layout estimate, +73 ps with
       an ideal clock), as does lbo_osd_engine alone (+74.8 ps and +194 ps). The
       write data is zeroed past the last live entry of a part word in the
       cycle of i_finish, and moving that a cycle later would move the
       column-store write cycles that the specification fixes.
   * - Formal proofs are bounded
     - Every formal task is a bounded check from reset, with the depths in
       dv/formal/README.rst. Slot reuse (a third admission into a slot freed
       by its H.e check, and its header) is reached only in the restricted
       deep environment, and the full environment is checked to step 20 to
       24. No unbounded proof was run.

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
   * - Hold constraints relaxed for layout
     - syn/lbo.sdc gives hold a clock uncertainty of 20 ps (50 ps for setup)
       and the inputs a minimum delay of 5 % of the period, because the
       inputs come from flops on the same clock tree. The best-corner hold
       margins after layout are 8.8 ps (lbo_osd_engine) to 24.0 ps
       (lbo_time_ref) unit by unit (make pnr-unit) and 5.5 ps on the whole
       block (make pnr, 6.8 ps at release 1.2). These values must be agreed
       with the integrator of the decoder chip.
   * - Setup margins at full size
     - The full build meets 384 MHz by +59.1 ps by the layout estimate and
       +73 ps with an ideal clock (make synth), against +11.7 ps and +25 ps at
       release 1.2 and +68.6 ps and +127 ps at release 1.1. Runs on the 1.3
       RTL while it was being integrated gave +43.5 ps to +87.0 ps by the
       layout estimate and +14 ps to +73 ps with an ideal clock. Alone, the
       tightest units are lbo_osd_engine (+4.1 ps by the layout estimate and
       -123 ps with an ideal clock, from its i_param input into the sorter's
       snapshot, until the sorter's snapshot was reworked, now +74.8 ps and
       +194 ps) and lbo_cnp (+7.9 ps by the layout estimate, on its
       port-to-port path from i_direct to o_ok under the 40 % port budgets,
       whose logic 1.3 did not change; 1.2 gave +51.4 ps on the same path).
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
   * - Mutant proofs rest on assumptions
     - M10, M30 and M33 are proved equivalent by eqy on the small build
       (dv/mutants/README.rst). Those proofs assume that a RAM ignores its
       pins while it is not enabled and that flops cut into shared inputs
       start equal, and the M30 proof holds from the first reset.
   * - Sweep unit testbench written by the sweep's designer
     - The reference inside dv/unit/osd_cs is a behavioural implementation of
       the specification's group order, for OSD-CS and the exhaustive sweep,
       independent of the RTL but not written by a verifier. The sweep is also
       checked at the top level against the reference model.
   * - Soft jobs and the exhaustive sweep outside the formal proofs
     - The formal harness ties PARAM3 and the BP flips to zero, so the proofs
       cover hard jobs with OSD-CS only. Flip beats, the packet length PB and
       the check timing of soft jobs are checked in simulation, by the job
       checker bound into lbo_top and by the scoreboard.
   * - K below lambda on one code only
     - Only the small tiny code has fewer than 16 non-pivot columns (13), so
       osde_short runs lambda' below lambda on the small build only. The
       layout and full runs print short_lambda_run 0. osde_lambdas runs every
       lambda from 1 to 16 on every build.
   * - One RTL branch not reached
     - make coverage reaches every branch but one, the saturation of the
       ingress beat counter on a frame far longer than the longest frame.
       long_frames reached it at release 1.2, and the longer soft frames of
       1.3 moved the point of saturation past its frames. Coverage stays above
       the 90 % target.
   * - Soft logical-failure runs on three codes
     - make lfr has soft samples for layout qc64, layout hgp and full hgp only.
       A qc256 sample file would be about 11 MB, and its run about a minute.
       The double build's soft and exhaustive-sweep paths are exercised by the
       lfr runs and were checked once against the fixed build by hand, but
       make test-model links only the fixed build, so they have no committed
       self-check.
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
     - One seed hits a part of the 91 event, phase and job-kind bins, and the
       rarest landed in about one seed in 20 of a 100-seed run. make coverage
       therefore runs the mixed test on 80 seeds beyond the listed ones and
       counts its bins with the other cover points. A change that makes a
       rare bin rarer can leave it unhit on these seeds, and make test-mixed
       reports the union over more.
   * - Memory reports across a time-base step
     - The reference model moves the adjacency act of a released job onto the
       new time base with its check, and its past reports, records,
       injections and clears with the step. The mixed test combines RAM
       errors with steps, flushes, switches and resets at random, but no
       directed test places an act on the cycle of a step.
   * - Table units of a burst cut by reset
     - The scoreboard takes the units that a burst stored before a reset as
       written, because no response comes for it. It judges the lock from the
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
   * - Memory-error reports outside the formal proofs
     - The job-path proofs give the engines' memory acts and the adjacency
       read flags to the solver, and prove the job outcomes of a UE (no
       handover after a BP UE, the engine free in the next cycle, the memory
       flag in the header) to the depths in dv/formal/README.rst. The harness
       lets an engine act in any cycle in which it may write, not only at a
       pass end. The error records, counters, captures and per-slot marks of
       the acts, and the void H.e check after an adjacency UE, are checked in
       simulation only, against the reference model.
   * - Erasure map outside the formal proofs
     - The job-path proofs keep ERASE clear, so every frame has the length of
       release 1.1 there. Frame lengths with erasure beats, and switches
       between a bank with ERASE and a plain bank, are checked in simulation
       only (erase_framing, erase_switch and the mixed test).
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
   * - Schedule upsets through a simulation backdoor
     - An error stored through MEM_INJECT always acts at C_0, because every
       pass reads every slot below L. Acts at a later check pass and at a
       variable pass are checked at the top level by mem_sched_upset, which
       flips stored bits through a task in the macro simulation models. The
       flip is placed from the RAM wrapper's layout, so it covers the
       schedule RAM only, in the small and layout builds.

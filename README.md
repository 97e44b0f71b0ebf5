# Lempa-BPOSD

Release 2.0: matrices up to 4,096 columns and sliding-window banks. The
VERSION register reads 2.0.

Lempa-BPOSD is a real-time syndrome decoder for one CSS sector of a quantum
LDPC code, in SystemVerilog. It runs normalized min-sum belief propagation,
and when BP does not converge it sorts the posteriors, eliminates over GF(2)
and sweeps the order-2 combination candidates (OSD-CS), or an exhaustive
search of order up to 4, on eight evaluators. A bank can take soft
syndromes, one readout byte per check, and then decodes measurement errors
jointly with data errors. A bank can run BP layer by layer instead of
flooding, and can keep a best candidate for each independent cluster of the
problem and release their combination. A bank can hold up to 4,096 columns,
and OSD then runs on its 512 least reliable. A window bank decodes a
circuit-level problem window by window and corrects each window's syndrome by
what the windows before it committed.
Every correction leaves in the exact cycle in which the time base equals the
syndrome's capture time plus a programmed latency D.

```
 syndrome AXIS --> lbo_ingress --> lbo_job_seq (2 slots, lbo_carry) ------> lbo_egress --> correction AXIS
                   (chain flag)      |        ^   ^ carry, H e_C              ^   (timed release, lbo_he_check)
                                     v        |                                |
                  lbo_bp_engine: lbo_bp_router, Benes networks, lbo_cnp lanes, lbo_vnp banks
                                     | posteriors                              |
                                     v                                         |
                  lbo_osd_engine: lbo_sorter -> lbo_gf2_elim -> lbo_osd0 -> lbo_osd_cs
                                                   | lbo_cluster_label     (lbo_cluster_best)
                                     ^ dense image, priors                     ^ column adjacency
 table AXI4 (write) --> lbo_code_store (bank 0, bank 1, bank switch) ----------+
 AXI4-Lite <--> lbo_regs (registers, counters, error-record FIFO) --> o_irq
```

## Features

- Up to 4,096 columns and 256 checks per build (`rtl/lbo_full.f`), with OSD
  on the first 512 sorted columns, a 128 x 64 layout build with OSD on all
  128, and a small test build of 128 x 32 with OSD on 64, from the same RTL.
- BP with 8-bit priors, 7-bit saturated messages, exact 10-bit posteriors,
  scaling in sixteenths, 1 to 32 iterations and an early stop on convergence.
  Each pass routes messages through a pipelined Beneš network set by a
  compiled schedule of at most 96 slots (12 on the layout build), with the
  columns held 16 to a variable-node bank at full size.
- Stable 64-bin counting sort over all N columns, one-column-per-cycle
  Gauss-Jordan elimination over the first N' = min(N, 512) sorted columns in
  up to 256 x 513 bits, OSD-0, and an order-2 sweep with lambda up to 16. The
  other columns stay zero in every OSD result, and a syndrome outside the span
  of the OSD columns ends OSD inconsistent. A bank with N <= 512 decodes as in
  release 1.4, in results and cycles.
- Two job slots, in-order engine grants, a cutoff 8 cycles before release that
  always sends the best result so far with a status code, and rejection records
  for every refused frame.
- Every timed event (cutoff, release, bank change, switch retirement) is
  decided a cycle ahead on the registered time base, and a time-base step is
  acted on in the following cycle, so no path runs from an input port to an
  output port. Every output port is driven from a flop, and the logic is reset
  from a registered copy of the reset input.
- Double-banked code store written through an AXI4 port while the other bank
  decodes, with a bank switch at a programmed capture-time boundary.
- SECDED on every SRAM (BP schedule, dense image, column adjacency, column
  store): a (72,64) Hsiao code per 64-bit chunk, encoded at the writer and
  decoded behind the RAM. A single-bit upset is corrected and the decode stays
  bit-exact. A double-bit upset is detected, and a job that used the bad data
  still leaves on its exact cycle with its best clean result and header bit 21
  set. Errors are counted once per job and RAM, captured and recorded, and a
  register injects one- or two-bit errors into the next stored write for test.
- A per-job erasure map: on a bank with ERASE set, each frame carries one bit
  per column after its syndrome, and an erased column takes the bank's
  ERASE_LLR as its prior in BP, in the iteration-0 hard decision and in every
  OSD cost. A map of all zeros decodes as a plain bank.
- A per-iteration scaling schedule: on a bank with ASCHED set, variable pass k
  scales its messages by entry k of a 32-entry ALPHA table, and the next check
  pass subtracts exactly the message that was sent. With both features off a
  bank decodes as in release 1.1.
- Soft syndromes: on a bank with SOFT set, each frame carries one signed
  readout byte per check. Its sign is the syndrome bit and its magnitude,
  capped at 63, the reliability of the measurement, which BP treats as one
  more variable node of degree one on its check. BP also decides, at every
  iteration, which measurements were wrong. OSD decodes the syndrome with
  those flips applied, and the correction packet carries the flips in extra
  beats after the data. The H.e check takes them into account.
- Exhaustive sweep: on a bank with OSD_E set, the sweep scores OSD-0 and
  every set of 1 to w (0 to 4) of the first 16 non-pivot columns, up to
  2,517 candidates in 315 groups of eight, with the same costs and tie rule
  as OSD-CS. Up to four flipped columns leave with the result.
- Every frame states its kind (soft, erasure map) in its header TUSER, and a
  kind that does not match the bound bank is rejected. The correction header
  has a 1.3 layout with a 12-bit scored count. With SOFT and OSD_E clear a
  bank decodes as in release 1.2.
- A layered BP schedule: on a bank with LAYERS set, the checks fall into 2 to
  8 contiguous layers given by seven boundaries in PARAM4, and pass k updates
  only layer k mod G, so each layer sees the posteriors that the layers before
  it have just updated. The iteration limit counts passes, every pass costs a
  flooding iteration, and no timing formula changes.
- Cluster-local OSD: on a bank with CLUSTER set, a labeller beside the
  elimination splits the smallest prefix of sorted columns that spans the
  syndrome into clusters on disjoint checks, up to eight at a time, one
  column per cycle. The sweep keeps a best OSD-CS candidate per cluster
  beside the overall best, and releases their combination, with up to 16
  flipped columns, when it costs strictly less. Merges come two cycles later
  than in OSD-CS. With LAYERS and CLUSTER clear a bank decodes as in release
  1.3.
- Sliding windows: on a bank with WINDOW set, each frame is one window of a
  circuit-level detector error model whose first NC columns are committed and
  whose first SH rows leave with the commit. The block keeps a carry K, and a
  window job decodes its raw syndrome XOR K. At the end of its H.e check K
  takes the syndrome of the committed columns and is shifted down by SH rows
  for the next window. A window waits for its predecessor's check before its
  BP starts, so its syndrome always holds the committed correction. A frame
  with START begins a chain, and a rejected window frame, a flush or a voided
  check breaks it, after which a window frame without START is rejected with
  reason 14. Packets carry only the commit columns. Banks wider than 512
  columns round the min-sum scaling to nearest, and every other bank decodes
  as in release 1.4.

The specification is in `doc/specification.rst`, the ports, registers and
table formats in `doc/interface.rst`, the unit contracts in
`doc/microarchitecture.rst` and the design review in `doc/design_review.rst`.
The test plan, with its cover points and the map from every required corner
case to its tests, is `doc/test_plan.rst`. The register header for software
is `include/lbo_regs.h`.

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint` (Verilator and slang on each build), `make test` (the
reference model's self-test, the logical-failure comparison, unit testbenches
and top-level tests), `make elab` (the synthesis read check for latches,
loops, undriven and multiply driven nets), `make coverage`, `make formal` and
`make mutants`. The six targets run side by side under one make job server
with a slot for each core (`JOBS`, which defaults to `nproc`), and every test,
build, proof, mutant row and logical-failure run takes a slot of its own, so a
step that is ending leaves its cores to the others. The simulator tests of a
list load the reference model as one library built before them, instead of
compiling it in every test. The large-matrix tests lead the test list, so the
longest tests of each build start first. Coverage builds its top-level
testbench ahead of the unit testbenches, starts its mixed runs first, because
they are its longest, and merges its data files in groups side by side. A
failing step still fails `make ci`, after every other step has finished and
printed its verdict. On a clean clone of commit 24b7661, which differs from
this tree only in README text, `.ci/run` passed every step in 2,867 s (48
minutes) on 8 cores with an empty HOME and the system PATH, package installs
included, with nothing else running on the machine. Its longest step is the
coverage run, at 2,631 s. The same command on an earlier tree took 1,437 s,
and the cause of the difference was not analysed.

Six targets run outside CI. `make test-mixed SEEDS=200` runs the mixed
disturbance test on 200 seeds of the small build (doc/test_plan.rst).
`make synth` synthesizes and times the full
build. `make pnr` lays out lbo_top of the 128 x 64 layout build as one flat
block, with every RAM macro placed, from one config (`syn/config.mk`) and one
SDC (`syn/lbo.sdc`), and proves the routed netlist equal to its RTL.
`make pnr-unit` lays out its eight units one at a time from the same config
and SDC (`UNIT=` picks one). `make lfr-large` runs the logical-failure
comparison on the 4,096-column code and on the full build's sliding windows.
`make gates` synthesizes the small build and runs the top-level smoke test and
a reset check from an unknown state on the netlist. The tools behind each step, their versions and their command lines
are in `tools/`.

Test codes are generated by `dv/gen/lbo_codegen.py` (NumPy and galois) into
`dv/tests/cases/`, and the sliding-window matrices by
`dv/gen/lbo_window_cases.py` from the circuit-level detector error models of
stim. The C reference model is in `dv/model/`. The Python packages are
installed into a virtual environment under the build folder by
`make python-env`, which `.ci/run` calls and the targets that run the
generator (`make lfr` and `make lfr-large`) use, so the system's own Python is
never changed. The tests run only the standard library's Python. The soft
samples and the window shots of `make lfr` are generated into the build folder
from the committed generators and their fixed seeds. The hand-built codes of
the cluster-local OSD tests and the codes of the large-matrix tests are
committed in the `cluster/` and `large/` folders of each build's case folder.

## Measured results

The figures below were measured on the RTL of this tree by the make target in
their row, except where a row names an earlier tree or commit. The build is
named where a figure depends on it.

| figure | target | measured | make target |
|---|---|---|---|
| release error over every decode | 0 cycles | 0 cycles in all 406 top-level runs of make test on this tree, in the .ci/run of the Build and test section, among them the grant tests of the three builds (a window job cut off in the cycle its BP would start, with a plain job waiting behind it, and that cutoff one cycle either side), the stop tests of the three builds (a cutoff, flush or step from four cycles before to one cycle after a column-store write), the spared-packet tests of the full build (a flush or a step in the header or a data beat of a 32-beat packet, and a window job whose gather outlasts its packet), every window test on the small and layout builds, and the mixed seeds of make test with window banks. Release 1.4 with large matrices: 0 over 4,330 packets in 320 tests | `make test` |
| BP iteration at L = 12 | at most 40 cycles | 40 cycles on the small, layout and full builds, with scaling schedules, erasure maps, soft jobs and layered jobs among the cases; 64 cycles at L = 24 (small) and 208 at L = 96 (full), as T_IT = 2L + 16 gives | `make test` (unit bp) |
| worst-case latency, full build, N = 512, 32 iterations, lambda 16 | at most 3,072 cycles | the release 1.4 figures hold on every full_latency test: with OSD-CS 2,555 cycles on qc256 (K = 257) for hard frames, frames with a map and soft frames, and on a layered bank with G = 8; 2,557 in cluster mode; 2,822 with the exhaustive sweep at w = 4; the formula gives 2,586 at K = 512 | `make test` (full_latency, full_latency_erase, full_latency_soft, full_latency_layered, full_latency_cluster, full_latency_osde) |
| worst-case latency, full build, N = 4,096, M = 256, L = 96, 32 iterations, lambda 16 | at most 9,216 cycles | the formula gives T_L + 8,942 at K = 512, which the tests check; full_latency_large's job (K = 258) completes its sweep at T_L + 8,911, and full_latency_window's window job (K = 260) at T_L + 8,911, and with D = 9,216 both are released complete | `make test` (full_latency_large, full_latency_window) |
| one syndrome every 2,048 cycles, table writes to the other bank | no rejections | no rejections, release error 0, on all three builds with hard frames, a map on every frame, soft frames, a layered bank with G = 8 and a cluster bank, and on the full build with the exhaustive sweep at w = 4, hard and soft | `make test` (rate_2048 and its five variants) |
| one frame every 8,192 cycles at N = 4,096, table writes to the other bank | no rejections | 6 frames, all accepted, every sweep complete, release error 0 | `make test` (rate_8192_large) |
| one window every 10,240 cycles at N = 4,096, L = 96, 32 iterations, lambda 16, D = 9,216 | no rejections, release error 0 | 6 windows, all accepted, every sweep complete, each syndrome raw xor K as the model gives it, release error 0 | `make test` (rate_window) |
| logical failures, 20,000 samples per code and run | within 10 % of double precision | 84 of 94 runs within the band in the .ci/run of this tree, two of them the window runs of the row below; the 87 runs of release 1.4 give the same ratios, missing on the same ten runs (qc256 flat 0.878, with the map 0.876, the exhaustive sweep of order 3 and 4 0.883 and 0.882, two and four layers 0.889 and 0.863, cluster mode 0.878 and soft 0.834, and qc64 with the map 0.895 and with the map and the scaling schedule 0.878, see known issues), and the counts of 14 of them were compared with the release 1.4 model and are equal. The five new runs of small/hgp128 (N 128 with OSD on 64) lie at 1.005 to 1.007 (the withheld-map run compares the map against none, 17,140 against 19,883), with the double build's count over all 128 columns printed beside (15,948 flat against 15,984 restricted) | `make lfr` |
| logical failures of the 4,096-column code, restricted OSD | reported, within 10 % of double as a target | full/hgp4096 at p = 0.001: 7,079 fixed against 6,978 double (1.014) with the rounded scaling of banks wider than N_OSD (8,211, 1.177, with the floor of release 1.4), and 6,933 for the double build with OSD over all 4,096 columns | `make lfr-large` |
| logical failures of sliding windows, circuit-level noise, 20,000 shots per code | within 10 % of double precision | small/win_tiny (p = 0.006) 384 fixed against 379 double (1.013, its banks are wider than the small build's N_OSD of 64, so the scaling rounds), layout/win_surface3 (p = 0.005) 605 against 594 (1.019), 0.10 to 0.12 ms a shot | `make lfr` |
| logical failures of sliding windows, full build | within 10 % of double precision | full/win_hgp (p = 0.004) 970 fixed against 945 double (1.026), full/win_qc32 (p = 0.007) 916 against 970 (0.944), full/win_qc64 (p = 0.006) 886 against 872 (1.016), with the scaling of these banks of more than 512 columns rounded; the double build with OSD over all N columns fails 929, 926 and 693 times; 37 to 144 ms a shot | `make lfr-large` |
| RTL line and branch coverage, small build | 90 % | 100 % of lines (2,951) and of branches (940), 90 points excluded, and 283 of 283 cover points hit, among them the window, START, chain, stop and grant points of the mixed test, over the 287 passing runs of 287 in the .ci/run of this tree | `make coverage` |
| mutants | 30 rows, at most two waived | 223 rows, all run in the .ci/run of this tree: 204 killed, 17 survivors proved equivalent by their eqy proofs and M47 and M111 waived as before. M232 and M233 stand on the elimination's retire flag, which an abort clears, and M234, written by hand, puts back the BP grant to the younger job in the older job's cutoff cycle. The rows M197 to M230 were drawn for the units of the window banks and the rounded scaling, and M231 (the carry clear of a START never set) was written with the test window_start_clear; M211 left the table with its line | `make mutants` |
| formal, job path and SECDED code, small build | proofs of release, order, fallback; every single error corrected and every double error flagged | 11 of 11 tasks pass at the depths of release 1.4 and carry at depth 34 (a window job's BP never starts before its predecessor's check has ended, software flushes), every job-path task but reach with WINDOW, START and PARAM5 free. Release, ownership, release_step, fallback, memory and carry run abc bmc3; record, reach, carry_cover and the SECDED tasks run smtbmc, reach with the window tied off (see known issues). Ownership checks the BP grant order with window jobs and fails at step 42 on the sequencer before its grant mend; carry_cover runs in the deep environment and reaches the cover of a window job cut off at its BP turn at step 33. In the .ci/run of this tree: reach 1,520 s, memory 863 s, ownership 796 s, carry_cover 753 s, record 550 s, release 280 s, carry 102 s, release_step 93 s, fallback 71 s and the SECDED tasks 2 s each | `make formal` |
| mixed disturbances, small build, 200 seeds | every seed passes | 200 of 200 seeds pass on the RTL and mixed test of this tree, 203 of 203 event, phase, job-kind, chain, stop and grant bins hit, among them 1,413 stops aimed from three cycles before to one cycle after a column-store write with the injection armed (699 cutoffs, 341 flushes and 373 steps) and 359 cutoffs of a window job aimed from one cycle before to one cycle after its BP grant with a plain job waiting behind it (114, 120 and 125), 1,174 s with 3 jobs beside other work; the scoreboard fails any packet that leaves off its cycle. Release 2.0: 200 of 200, and on the layout build 40 of 40 seeds (`make test-mixed SEEDS=40 MIXED_BUILD=layout MIXED_JOBS=2`) with 112 of the 175 bins hit, the other 63 being those of banks wider than N_OSD, which that build cannot have. Release 1.4: 200 of 200 | `make test-mixed SEEDS=200 MIXED_JOBS=3` |
| full-build timing at 384 MHz (2,604 ps) | no negative slack | met: lbo_top, 2,397,769 cells, +28.5 ps by the layout estimate (a dense-image read through its SECDED decoder to the flag flops) and +66 ps with an ideal clock (the table port's AWADDR to the chunk count of lbo_tbl_axi), 695 s on 3 threads beside other work; release 2.0 gave +21.2 and +86 ps. The netlist breaks the drive limits of many nets, which no buffer repair fixes at this size (see known issues) | `make synth` |
| full-build timing of each unit alone, 40 % port budgets | no negative slack | layout estimate and ideal clock: lbo_cnp +79.4 and +132 ps, lbo_bp_router +146.6 and +200, lbo_bp_engine +105.5 and +229, lbo_osd_cs +123.9 and +252, lbo_cs_score +90.7 and +189, lbo_regs +90.1 and +327, lbo_mem_regs +351.7 and +384, lbo_ingress +69.1 and +114, lbo_tbl_axi +369.7 and +350, lbo_slot_rec +114.2 and +81, lbo_carry +25.7 and +297, lbo_he_check +26.7 and +94, lbo_egress +39.3 and +65, lbo_job_seq +21.0 and +84 (135,647 cells, both paths from input ports to o_err_valid); missed with an ideal clock on unit input budgets: lbo_code_store +22.9 and -748 (see known issues). Only lbo_ingress and lbo_egress, the units whose logic changed with the collision reference, and lbo_job_seq, whose BP grant changed, were run again on this tree | `make synth-unit` |
| layout of lbo_top, 128 x 64 build, whole and flat, WC and BC corners | every net routed, no router DRC violation, no negative slack after extraction, equivalent | 356,800 cells (17 RAM macros, all placed) in a core of 143,395 um²; 368,103 nets routed with none open and no router DRC violation; worst setup slack +205.4 ps (WC, from i_time_base through hold buffers to the time reference) and +811.7 ps (BC), worst hold slack +37.2 ps (WC) and +6.9 ps (BC, inside the tag pipeline of the sweep scorer), worst hold slack at an output +345.3 ps (WC) and +133.9 ps (BC) under the output minimum delay of -120 ps; routed netlist proved equal to its RTL; synthesis 117 s, layout 1,377 s and equivalence 338 s on 3 threads beside other work, on commit 48fe238, whose RTL is this tree's. No ECO or metal change was needed, and none is in the tree. Release 2.0, with an output minimum delay of 20 ps: +230.8 ps WC setup and +6.5 ps BC hold | `make pnr` |
| layout of the 128 x 64 build, unit by unit, WC and BC corners | routed, no DRC, no negative slack, equivalent | all eight units with the output hold constraint of syn/lbo.sdc, each routed with no open net and no router DRC violation, every RAM macro placed, and each routed netlist proved equal to its RTL; the worst setup slack of every unit is at WC and its worst hold slack at BC: lbo_ingress 8,578 cells, setup +233.8 ps, hold +5.0 ps; lbo_regs 12,211 cells, +305.2 and +7.4 ps; lbo_code_store 63,966 cells (14 macros), +270.9 and +15.2 ps; lbo_bp_engine 81,692 cells, +213.3 and +8.9 ps; lbo_osd_engine 173,384 cells (3 macros), +136.3 and +7.9 ps, on commit 696629b, whose RTL is this tree's, its worst setup paths running from i_abort to the output ports under the unit's port budgets; lbo_time_ref 877 cells, +38.7 and +9.5 ps; lbo_job_seq 23,783 cells, +65.7 and +5.9 ps, on commit 48fe238, whose RTL is this tree's, its worst setup path running from i_bp_tag to o_err_valid under the unit's port budgets; lbo_egress 32,284 cells, +88.9 and +6.7 ps. The cells added since the last release are hold buffers on the outputs. The other six ran on commit 0c34a45, whose RTL of those units differs from this tree's only in assertion code and in the parentheses of one compare, and lbo_ingress again on d886a0c with the same figures. Wall time per unit on 2 threads beside other work, synthesis, layout and equivalence together: 104 s, 232 s, 302 s, 448 s, 232 s and 157 s, lbo_osd_engine 378 s and lbo_job_seq 271 s on 3 threads | `make pnr-unit FLOW_THREADS=2` |
| gate-level checks, small build | smoke test passes, control outputs known after reset from X | small build of 128 x 32, 213,779 cells (41,620 registers), the smoke test passes on the netlist from X, and after a reset of 1 or 4 cycles every control output is low through reset, known in the first cycle after it and for 300 idle cycles, 8 of 8 checks; 157 s beside other work, on commit 48fe238, whose RTL is this tree's | `make gates` |

## Known issues

See `doc/known_issues.rst`.

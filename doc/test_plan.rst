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
* every header field and data word,
* H.e = s whenever the status says OSD ran or BP converged,
* the chosen cost against the OSD-0 cost, recomputed by the testbench's own
  elimination for statuses 1 to 3.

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
flush_eve            small (2 seeds), software flushes and steps whose flush cycle
                     layout           is just before a release or a cutoff
switch_resolve_eve   small (2 seeds)  a pending switch cancelled or completed in a
                                      flush cycle whose next cycle is its
                                      active-bank change or its retirement
arm_next_cycle       small (2 seeds)  arms with B one cycle after the applying
                                      cycle, D of 0 and 1, and B near a 32-bit
                                      boundary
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
mem_unused_chunks    small            errors in slots at and above L, in dense
                                      padding, and in dense and adjacency
                                      columns at or above N of a smaller code
mem_adj_check        small, layout    a double then a single adjacency error
                                      under the H.e check of every status kind
mem_inject_traffic   small            arms during background table bursts, then
                                      decodes from the written bank
mem_inject_switch    small            an arm while a switch is pending, refused
                                      writes, and the first write after it
mem_cutoff_mark      small            cutoffs one cycle before, on and after the
                                      schedule, dense and column-store acts
mem_record_flood     small            a schedule double error at I = 32 over 40
                                      jobs, one record each, no FIFO overflow
mem_registers        small            MEM_INJECT fields, ARM and DONE, a CE
                                      capture, its clear and the interrupt
==================== ================ =============================================

Unit tests
----------

========= ===================== ===============================================
test      builds                reference
========= ===================== ===============================================
bp        small (2 seeds),      the reference model's BP trace, with reset and
          layout, full          abort in mid-job, and planted schedule flags
gf2_elim  small, layout, full   vectors generated with galois
osd_cs    small, layout, full   a behavioural model of the sweep's group order
ecc       small                 the testbench's own encoder and decoder of the
                                specification's code, and a model of the
                                stored codewords for the RAM wrapper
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
cycle, and learns at BRESP whether the burst was written. The model applies an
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

============================================ ==================================
item of the memory-protection verification   tests
============================================ ==================================
model predicts marks, results, engines and   make test-model, every mem_ test
registers, all checked against it
single and double error, each RAM and bank   mem_single_double
schedule double error, both banks in flight  mem_sched_two_banks
dense error, converging and OSD jobs         mem_dense_paths
column store: merged, after the cutoff, last mem_cstore_groups
partly used word
chunk no reader uses                         mem_unused_chunks, mem_cstore_groups
adjacency error under the H.e check          mem_adj_check
injection during table traffic and a switch  mem_inject_traffic, mem_inject_switch
D below the worst case with a mark pending   mem_cutoff_mark
release cycles exact, FIFO never flooded     every mem_ test, mem_record_flood
SECDED unit test and bounded proof           the ecc unit test
============================================ ==================================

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
       mem_registers
E8     every mem_ test (model order)            none
E9     make pnr, make elab, ecc unit test       none
E10    specification only                       none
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
c_lambda_above_k           an OSD-CS or OSD-0 status with lambda above N - rank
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
========================== ====================================================

Phase times for the cutoff points use the specification's formulas for a job
that finds both engines free. The packet and H.e check window of a release is
taken as NB + ceil(N/8) + 7 cycles from its header. In the small build a
packet has one data beat, so c_lost_first_data and c_lost_last are hit by the
same beat. A lost beat between the first and the last needs the layout or full
build, whose overflow tests are not measured for coverage.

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

The run fails below 90 % of lines or of branches in total, when a cover point
is unhit, when a test fails that is not a known failure, or when a build,
the merge or the report cannot run. A failing test's data is not merged.
Annotated sources are left in build/coverage/annotated.

Exclusions
~~~~~~~~~~

We exclude only code that cannot run in the measured build: case items of
state enums that every value already names, constant functions that only set
parameters, code that needs more than one schedule unit per slot or a longer
evaluator padding chain, and one branch arm that Verilator does not count
because the arm is a ``return``. The waiver file gives the reason for each.

Results
~~~~~~~

Measured by ``make coverage`` on the small build of the release RTL, over the
51 small-build top-level tests and the 4 small-build unit tests, all passing,
with 46 points excluded. The run took 293 s with 6 jobs.

========================== ================== ==================
file                       lines              branches
========================== ================== ==================
lbo_ingress.sv             124/124, 100 %     35/36, 97.2 %
lbo_tbl_axi.sv             161/161, 100 %     46/47, 97.9 %
22 other files under rtl/  1442/1442, 100 %   465/465, 100 %
total                      1727/1727, 100 %   546/548, 99.6 %
========================== ================== ==================

Not hit:

* lbo_ingress.sv line 183, the saturation of the beat counter, which needs a
  frame that runs far past its expected last beat.
* lbo_tbl_axi.sv line 334, the arm that drops a unit completed in the first
  cycle of reset, which needs the last beat of a unit in exactly that cycle.

Every cover point of lbo_tb_cover.sv is hit, c_step_while_pending (finding
S3) and the new points of steps and flushes around a release among them.

Not measured: the layout and full builds (the tests of those builds run in
``make test`` only), and code that only those builds reach.

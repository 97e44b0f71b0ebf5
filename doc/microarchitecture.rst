Lempa-BPOSD microarchitecture
=============================

We build the block from the units below, all on one clock. The specification
fixes the cycle of every observable event, so every unit boundary below is
also a timing contract. Port lists are in lbo_top.sv, and shared constants and
types in lbo_pkg.sv, which imports the build's lbo_cfg_pkg.

Units
-----

================= ==========================================================
unit              job
================= ==========================================================
lbo_ingress       stream framing, bank binding, admission checks, R
lbo_job_seq       two slots and their records (lbo_slot_rec: record, map and
                  cutoff time), engine grants, cutoff, flush
lbo_bp_engine     BP engine top: lbo_bp_router, lbo_benes (two), M_MAX
                  lbo_cnp lanes, N_MAX/2 lbo_vnp banks
lbo_osd_engine    OSD engine top: lbo_sorter, loader, lbo_gf2_elim,
                  lbo_osd0, lbo_osd_cs
lbo_egress        gather, timed release, overflow, H.e check
lbo_code_store    table port, both banks, locks, bank switch
lbo_regs          AXI4-Lite registers, counters, error-record FIFO, interrupt
lbo_time_ref      registered time base, discontinuity detection
lbo_ram_1p        one-port RAM wrapper, flops up to 4,096 bits, else ASAP7
                  fakeram macros: fakeram7_64x256 up to 64 words,
                  fakeram7_128x64 for widths up to 64, else
                  fakeram7_256x256, with a hold register on the read data
================= ==========================================================

Conventions
-----------

* An event "at t" is a one-cycle pulse in cycle t. The receiver registers its
  effect at the end of t.
* RAM reads have a latency of one cycle. The read data is valid in the cycle
  after the enable and holds until the next enable.
* Engines get the parameters and priors of their bound bank, selected in
  lbo_top by the bank the sequencer holds for the engine.

Sequencer and engines
---------------------

The sequencer keeps for each slot a record (lbo_pkg::slot_rec_t) and a
column-to-pivot-row map. Every engine write carries a job_tag_t (slot and a
4-bit admission count). A write is taken only when the slot is busy, the tag
matches, and the slot has not been cut off, including in the cutoff cycle.

BP engine:

* i_start in cycle S with the tag and syndrome. o_busy is high from S + 1 until
  the engine is free, and low in the cycle of i_start.
* o_conv at C_k, o_hd_wr with o_hd and o_iters at V_k, o_done at C_I, as the
  specification gives, each with o_tag.
* i_param is sampled at i_start. i_prior must hold the bound bank's priors for
  the whole job, because the banks reload them at every variable pass.
* o_iters is I at o_done. o_hd bits of columns at or above N are 0, and o_post
  of those columns is undefined.
* After o_done the engine holds o_post until i_release (in cycle H, the same
  cycle as the OSD i_start) and is free from H + 1. After o_conv it is free
  from C_k + 1. i_abort in any cycle makes it free from the next cycle.

OSD engine:

* i_start in cycle H samples i_post. o_busy is high from H + 1 until the
  engine is free.
* o_map_wr writes map entries as sorted columns retire, before E0.
* o_osd0_wr at E0 with o_rank, o_inconsistent and o_sol0 (the solution on the
  pivot rows).
* o_best_wr at every merge, E0 + 12 + x, with the current best pivot-row
  solution, flipped columns (original indices) and the count scored.
  o_best_complete with the last merge. o_done with the last merge, or at E0
  when inconsistent.

Inside the OSD engine lbo_osd0 hands the sweep its inputs at E0: K, the
signed per-pivot-row deltas (``-p`` of the pivot column where the
OSD-0 bit is 1, ``+p`` where it is 0, 0 on non-pivot rows), the column store
read port (eight reduced columns with original index and prior per word) and
the buffer of the first 16 non-pivot columns. The sweep ranks candidates by
their cost minus the OSD-0 cost, which orders them exactly as their costs, so
the OSD-0 cost itself is not computed.

Egress:

* o_cut_valid with o_cut_slot at the cutoff c. The record is frozen from c + 1.
* The egress samples the frozen record for the NB beats in c + 1 to c + NB
  into a per-slot buffer,
  sends the header at R, pulses o_released_valid at R, runs the H.e check and
  pulses o_free_valid at E. The sequencer frees the slot at the end of E.
* i_flush in cycle t cancels every cut job whose header is not sent, and the
  egress sends no header in t.

Gather rule for OSD statuses: a column whose map entry is a pivot takes the
best solution's bit on its row, and any other column is 1 when it is one of the
valid flipped columns. Columns at or above N are 0.

Code store
----------

Both banks' PARAM and PRIOR are flops, and every bank output is visible at all
times. SCHED, DENSE and ADJ are lbo_ram_1p instances per bank. The read ports
carry a bank select. A locked bank is never written, so reads and writes never
meet on one RAM.

Timing structure
----------------

* The Beneš networks are registered every few stages. The check pass is
  L + 8 cycles from the first schedule read to the convergence decision, and
  the variable pass L + 8 cycles to the new hard decision.
* The loader shifts in all N_MAX sorted positions, and positions at or above N
  enter as zero columns, so sorted column 0 reaches the retire position. The
  sorter's histogram pass counts, for every key, the columns below it, so no
  separate prefix pass is needed.
* The elimination pivot loop is one cycle per column. A column retires one
  cycle after its step, and rank, pivot rows and the reduced syndrome are final
  two cycles after the last step. The full row operation
  lands a cycle later, only the next column's bits are forwarded, the pivot
  search for the next column runs for both values of the pivot row's bit, and
  the one-hot pivot that fans out to the array is a separate register from the
  one in the loop.
* The sweep's masked sums are carry-save trees, pipelined over the 12-cycle
  issue-to-merge latency.
* 64-bit additions (R, B + D) take two cycles.
* The time base reaches only flops. lbo_time_ref registers it once
  (o_time_prev), compares it with the previous value plus one (o_step_now,
  used only to load flops) and registers that as o_time_step, which marks the
  flush cycle of a discontinuity. A unit with a timed event at time X keeps
  X - 1 in a register and loads its event flop with
  ``i_time_base == X - 1 && !i_step_now``, so the event fires from a flop in
  the cycle whose expected time is X. Magnitude compares (age, late, floor,
  arm) use o_time_prev.
* Every output port of lbo_top is a flop output. lbo_top registers i_rst_n
  once and every unit's logic is reset from that register (rst_n_r), while the
  port flops (readies, valids, responses, o_irq) are reset by i_rst_n itself.
  The ports are so quiet from the second cycle of reset, and no transfer is
  taken while the logic behind the port is in reset. The registered reset also
  gives the reset tree a whole cycle.
* An event flop loaded in a flush cycle is qualified with the flush, so a job
  or switch that the flush removes has no event in the next cycle.

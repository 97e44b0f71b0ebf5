Known issues
============

Each entry is a failing test, a missed target, a feature not yet built or a
weakness found by review, with its reason. None of them fails CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - issue
     - reason and status
   * - Combinational path from i_time_base to o_cor_tvalid and o_cor_tdata
     - A header is due in the cycle the time base equals R, and a
       discontinuity in that same cycle must suppress it, so the port outputs
       depend on this cycle's time base through two 64-bit equality compares.
       With 40 % of the period outside the block on each side, the egress
       alone meets 2.6 ns with 51 ps to spare (make synth-unit
       UNIT=lbo_egress). The integrator must budget this port-to-port path.
   * - Synthesis read check warnings
     - make elab passes with no latch, loop, undriven or multiply driven net,
       but reports 35 warnings that an x written in the text could pass into a
       two-state conversion. They are left as warnings and are not waived.
   * - Error-record FIFO depth not in the reference model
     - The model keeps every record. The reject_reasons test checks the drop of
       records past 16, the OVERFLOW flag and its interrupt in the testbench
       itself.
   * - Sweep unit testbench written by the sweep's designer
     - The reference inside dv/unit/osd_cs is a behavioural implementation of
       the specification's group order, independent of the RTL but not written
       by a verifier. The sweep is also checked at the top level against the
       reference model.
   * - The block does not check a schedule
     - A bank whose schedule does not hold every edge exactly once gives
       undefined BP results, as the interface document states.
   * - Table-port mutants M30 and M33 survive
     - Both change a value that is overwritten before any use (the beat
       counter's reset value, and the unit address of a PARAM burst). An eqy
       proof of M30 failed on several partitions and none was run for M33, and
       both waivers are taken by M04 and M10, so the rows of lbo_tbl_axi are
       not yet in the CI mutant run.
   * - Full-size synthesis misses 384 MHz
     - make synth gives lbo_top 1,261,638 cells with a worst setup slack of
       -131 ps by the layout estimate and -362 ps with an ideal clock at
       2,604 ps. Every unit alone meets the clock by the layout estimate
       except lbo_job_seq, lbo_code_store and lbo_err_fifo (-34, -43 and
       -7 ps with 40 % port budgets). The top-level paths start at
       i_time_base, whose same-cycle equality compares (time step, cutoff)
       fan out through the flush and the engine aborts into RAM addresses,
       and at i_rst_n, which gates the ready outputs. The planned fix
       registers the time base decisions one cycle ahead (compares against
       R - 1 and the cutoff - 1, the internal flush one cycle after a step),
       takes the 64-bit subtracts of the ingress and the bank switch from a
       registered time base, and drives the ready outputs from flops.
   * - Hold constraints relaxed for layout
     - syn/lbo.sdc gives hold a clock uncertainty of 20 ps (50 ps for setup)
       and the inputs a minimum delay of 5 % of the period, because the
       inputs come from flops on the same clock tree. With 20 ps, hold repair
       on lbo_osd_cs ran out of buffers. These values must be agreed with the
       integrator of the decoder chip.
   * - Layout of the whole block
     - make pnr lays out the 128 x 64 build unit by unit (seven units, all
       routed with no router DRC violation and no negative slack at both
       corners, each proved equal to its RTL). lbo_top itself, the paths
       between units and DRC beyond the router's were not run, and the
       synthesized netlist was not simulated from an unknown state.

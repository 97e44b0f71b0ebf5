# phase_r takes only the five phase values, so the default arm of the
# phase-end decode is never selected. phase_r stays sequential from zero and
# every other flop is cut. The sorter, elimination array, OSD-0 extractor and
# sweep are read as black boxes, because neither design changes them, and
# are then cut at their pins.
[gold]
read_slang -D SYNTHESIS --blackboxed-module lbo_sorter --blackboxed-module lbo_gf2_elim --blackboxed-module lbo_osd0 --blackboxed-module lbo_osd_cs --blackboxed-module lbo_cluster_label --blackboxed-module lbo_cluster_best rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_ecc_enc.sv rtl/lbo_ecc_dec.sv rtl/lbo_ram_ecc.sv dv/mutants/eqy/lbo_ram_1p_pins.sv rtl/lbo_cs_gen.sv rtl/lbo_cs_eval.sv rtl/lbo_sorter.sv rtl/lbo_gf2_elim.sv rtl/lbo_osd0.sv rtl/lbo_osd_cs.sv rtl/lbo_cluster_best.sv rtl/lbo_cs_lookup.sv rtl/lbo_cs_score.sv rtl/lbo_cluster_label.sv rtl/lbo_osd_engine.sv --top lbo_osd_engine
hierarchy -top lbo_osd_engine
proc
expose -input t:lbo_sorter t:lbo_gf2_elim t:lbo_osd0 t:lbo_osd_cs %u %u %u %co1 t:lbo_sorter t:lbo_gf2_elim t:lbo_osd0 t:lbo_osd_cs %u %u %u %d
expose t:lbo_sorter t:lbo_gf2_elim t:lbo_osd0 t:lbo_osd_cs %u %u %u %ci1 t:lbo_sorter t:lbo_gf2_elim t:lbo_osd0 t:lbo_osd_cs %u %u %u %d
delete t:lbo_sorter t:lbo_gf2_elim t:lbo_osd0 t:lbo_osd_cs
prep -top lbo_osd_engine
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff w:phase_r %ci1:+[Q] %d
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --blackboxed-module lbo_sorter --blackboxed-module lbo_gf2_elim --blackboxed-module lbo_osd0 --blackboxed-module lbo_osd_cs --blackboxed-module lbo_cluster_label --blackboxed-module lbo_cluster_best rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_ecc_enc.sv rtl/lbo_ecc_dec.sv rtl/lbo_ram_ecc.sv dv/mutants/eqy/lbo_ram_1p_pins.sv rtl/lbo_cs_gen.sv rtl/lbo_cs_eval.sv rtl/lbo_sorter.sv rtl/lbo_gf2_elim.sv rtl/lbo_osd0.sv rtl/lbo_osd_cs.sv rtl/lbo_cluster_best.sv rtl/lbo_cs_lookup.sv rtl/lbo_cs_score.sv rtl/lbo_cluster_label.sv mutant/rtl/lbo_osd_engine.sv --top lbo_osd_engine
hierarchy -top lbo_osd_engine
proc
expose -input t:lbo_sorter t:lbo_gf2_elim t:lbo_osd0 t:lbo_osd_cs %u %u %u %co1 t:lbo_sorter t:lbo_gf2_elim t:lbo_osd0 t:lbo_osd_cs %u %u %u %d
expose t:lbo_sorter t:lbo_gf2_elim t:lbo_osd0 t:lbo_osd_cs %u %u %u %ci1 t:lbo_sorter t:lbo_gf2_elim t:lbo_osd0 t:lbo_osd_cs %u %u %u %d
delete t:lbo_sorter t:lbo_gf2_elim t:lbo_osd0 t:lbo_osd_cs
prep -top lbo_osd_engine
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff w:phase_r %ci1:+[Q] %d
setundef -zero -init

# CUT POINTS
# Every other flop is a shared input (Q) and a compared output (D), and so is
# every pin of the four black boxes.
[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *.q
gold-match *.d
gold-match *.c
gold-match *

[collect *]
group o_done *

[strategy pdr]
use sby
engine abc pdr
xprop off

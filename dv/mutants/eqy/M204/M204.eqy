# The drawn fault takes NC' as nc <= n ? nc : n instead of nc < n ? nc : n.
# The two differ only where nc equals n, and there both give the same value.
# Every flop is cut, which leaves one combinational partition.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_he_check.sv --top lbo_he_check
prep -top lbo_he_check
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv mutant/rtl/lbo_he_check.sv --top lbo_he_check
prep -top lbo_he_check
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff
setundef -zero -init

# CUT POINTS
# Each flop is a shared input (Q) and a compared output (D).
[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *.q
gold-match *.d
gold-match *.c

[collect *]
group o_free_valid *

[strategy pdr]
use sby
engine abc pdr
xprop off
